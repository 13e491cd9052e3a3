# =============================================================================
# regulation.py : regulation controller and state word
# =============================================================================

from typing import List, NamedTuple, Optional

from .routing import MODE_THB, MODE_TRB

TEMP_MAX_CODE = 0x3FF


# -----------------------------------------------------------------------------
# State word
# -----------------------------------------------------------------------------
class StateWord(NamedTuple):
    mode: int
    lth: int
    epoch: int
    drained: int
    throttle: int
    t_l: int
    floor: int

    def pack(self) -> int:
        return (
            (self.mode << 24)
            | (self.lth << 21)
            | (self.epoch << 20)
            | (self.drained << 19)
            | (self.throttle << 18)
            | (self.t_l << 8)
            | self.floor
        )

    @staticmethod
    def unpack(value: int) -> "StateWord":
        return StateWord(
            mode=(value >> 24) & 1,
            lth=(value >> 21) & 7,
            epoch=(value >> 20) & 1,
            drained=(value >> 19) & 1,
            throttle=(value >> 18) & 1,
            t_l=(value >> 8) & 0x3FF,
            floor=value & 0xFF,
        )


STATE_WORD_W = 25


def reset_word(mz: int) -> StateWord:
    return StateWord(MODE_TRB, mz, 0, 1, 0, TEMP_MAX_CODE, 64)


# -----------------------------------------------------------------------------
# Controller
# -----------------------------------------------------------------------------
class SampleResult(NamedTuple):
    applied: bool
    held: bool
    throttle_set: bool
    throttle_cleared: bool
    drain_stall: bool


class Regulation:
    """Routing state machine of the root controller, advanced per sample."""

    def __init__(self, mz: int, t_l: int = TEMP_MAX_CODE, t_s: int = 0, floor: int = 64):
        self.mz = mz
        self.t_l = t_l
        self.t_s = t_s
        self.floor = floor
        self.mode = MODE_TRB
        self.lth = mz
        self.epoch = 0
        self.drained = 1
        self.throttle = 0
        self.held: Optional[tuple] = None
        self.drain_stall = 0
        self.state_changes = 0
        self.last_max = 0
        self.apply_due = False
        self.history: List[tuple] = []

    # Thresholds and floor share the register block's refusal rules
    def write_thresholds(self, t_l: int, t_s: int) -> bool:
        if t_s >= t_l:
            return False
        self.t_l = t_l
        self.t_s = t_s
        return True

    def word(self) -> StateWord:
        return StateWord(
            self.mode, self.lth, self.epoch, self.drained, self.throttle, self.t_l, self.floor
        )

    def routing(self) -> tuple:
        return (self.mode, self.lth)

    def _target(self, hot: bool, cool: bool) -> Optional[tuple]:
        if hot:
            if self.mode == MODE_TRB:
                return (MODE_THB, self.mz - 1)
            if self.lth > 0:
                return (MODE_THB, self.lth - 1)
            return None
        if cool and self.mode == MODE_THB:
            if self.lth < self.mz:
                return (MODE_THB, self.mz)
            return (MODE_TRB, self.mz)
        return None

    def _apply(self, target: tuple) -> None:
        self.mode, self.lth = target
        self.epoch ^= 1
        self.drained = 0
        self.state_changes += 1
        self.history.append(target)

    def sample(self, max_code: int) -> SampleResult:
        self.last_max = max_code
        hot = max_code > self.t_l
        cool = (max_code < self.t_s) and not hot
        old_throttle = self.throttle
        applied = held = stall = False

        if hot and not self.drained:
            self.throttle = 1
            self.drain_stall = 1
            stall = True
        elif hot:
            target = self._target(True, False)
            if target is None:
                self.throttle = 1
            else:
                self._apply(target)
                applied = True
        elif cool:
            self.throttle = 0
            target = self._target(False, True)
            if target is not None:
                if self.drained:
                    self._apply(target)
                    applied = True
                else:
                    self.held = target
                    held = True

        return SampleResult(
            applied=applied,
            held=held,
            throttle_set=self.throttle and not old_throttle,
            throttle_cleared=old_throttle and not self.throttle,
            drain_stall=stall,
        )

    def confirm(self) -> None:
        """Drain of the old set confirmed at the root."""
        self.drained = 1
        self.drain_stall = 0

    def apply_held(self) -> bool:
        """Cycle after confirmation: apply the latest held change."""
        target, self.held = self.held, None
        if target is None or target == self.routing():
            return False
        self._apply(target)
        return True

    def cycle(self, sample: Optional[int] = None,
              confirm: bool = False) -> Optional[SampleResult]:
        """One controller cycle with the outcomes of simultaneous events of
        the datasheet (section 10.1). A held change due in this cycle goes in
        first, and the sample then sees it as unconfirmed. A sample in the
        cycle of a confirmation still sees the change as unconfirmed."""
        if self.apply_due:
            self.apply_due = False
            self.apply_held()
        result = None
        if sample is not None:
            result = self.sample(sample)
        if confirm:
            self.confirm()
            self.apply_due = True
        return result


# -----------------------------------------------------------------------------
# Checks on observed state words
# -----------------------------------------------------------------------------
def legal_successors(mode: int, lth: int, mz: int) -> List[tuple]:
    """Routing states one change can lead to, hot and cool moves together."""
    if mode == MODE_TRB:
        return [(MODE_THB, mz - 1)]
    successors = []
    if lth > 0:
        successors.append((MODE_THB, lth - 1))
    if lth < mz:
        successors.append((MODE_THB, mz))
    else:
        successors.append((MODE_TRB, mz))
    return successors


def check_word_change(old: StateWord, new: StateWord, mz: int) -> List[str]:
    """Problems with one change of the root's state word, if any."""
    problems = []
    routing_changed = (old.mode, old.lth) != (new.mode, new.lth)
    if routing_changed:
        if (new.mode, new.lth) not in legal_successors(old.mode, old.lth, mz):
            # A held change skips the intermediate state only through its own table row
            problems.append("routing %s -> %s is not a move of the table"
                            % ((old.mode, old.lth), (new.mode, new.lth)))
        if new.epoch == old.epoch:
            problems.append("routing changed without an epoch flip")
        if not old.drained:
            problems.append("routing changed while the previous change was unconfirmed")
        if new.drained:
            problems.append("drained set in the cycle of a flip")
    elif new.epoch != old.epoch:
        problems.append("epoch flipped without a routing change")
    if new.mode == MODE_TRB and new.lth != mz:
        problems.append("Tr_B with L_th %d" % new.lth)
    if new.drained and not old.drained and routing_changed:
        problems.append("drained and flip together")
    return problems

# =============================================================================
# thermal.py : vertical thermal plant of the mesh
# =============================================================================

import math
from typing import Dict, List, Tuple

TEMP_MAX_CODE = 0x3FF


class ThermalPlant:
    """Per-column stack model with a first-order lag.

    The steady state follows Eq. (1) and (2) of the ArR-DTM paper (section 2):
    lateral coupling is ignored, the bottom layer sits on the heat sink, and
    each layer adds the power of every layer above it over g_inter. Power of a
    node is a static part plus an energy per flit that its router forwards.
    Temperatures move toward the steady state with time constant tau.
    """

    def __init__(
        self,
        mesh: Tuple[int, int, int],
        t_amb: float = 45.0,
        g_hs: float = 0.5,
        g_inter: float = 1.0,
        p_static: float = 1.0,
        e_flit: float = 4.0,
        tau: float = 2000.0,
        code_per_degree: float = 4.0,
    ):
        self.mesh = mesh
        self.t_amb = t_amb
        self.g_hs = g_hs
        self.g_inter = g_inter
        self.p_static = p_static
        self.e_flit = e_flit
        self.tau = tau
        self.code_per_degree = code_per_degree
        count = mesh[0] * mesh[1] * mesh[2]
        self.power = [p_static] * count
        self.temp = self.steady_state()

    def index(self, x: int, y: int, z: int) -> int:
        return x + self.mesh[0] * (y + self.mesh[1] * z)

    # -------------------------------------------------------------------------
    # Power from traffic
    # -------------------------------------------------------------------------
    def set_activity(self, flits_per_cycle: List[float]) -> None:
        """Sets each node's power from its forwarded flits per cycle."""
        self.power = [self.p_static + self.e_flit * rate for rate in flits_per_cycle]

    # -------------------------------------------------------------------------
    # Eq. (1) and (2)
    # -------------------------------------------------------------------------
    def steady_state(self) -> List[float]:
        mx, my, mz = self.mesh
        temp = [0.0] * (mx * my * mz)
        for y in range(my):
            for x in range(mx):
                column = [self.power[self.index(x, y, z)] for z in range(mz)]
                above = [sum(column[z:]) for z in range(mz)]
                level = self.t_amb + above[0] / self.g_hs
                temp[self.index(x, y, 0)] = level
                for z in range(1, mz):
                    level += above[z] / self.g_inter
                    temp[self.index(x, y, z)] = level
        return temp

    def advance(self, cycles: int) -> None:
        target = self.steady_state()
        blend = 1.0 - math.exp(-cycles / self.tau)
        self.temp = [t + (s - t) * blend for t, s in zip(self.temp, target)]

    # -------------------------------------------------------------------------
    # Sensor codes
    # -------------------------------------------------------------------------
    def code(self, temperature: float) -> int:
        value = int(round(temperature * self.code_per_degree))
        return max(0, min(TEMP_MAX_CODE, value))

    def codes(self) -> List[int]:
        return [self.code(t) for t in self.temp]

    def max_code(self) -> int:
        return max(self.codes())

    def layer_means(self) -> Dict[int, float]:
        mx, my, mz = self.mesh
        means = {}
        for z in range(mz):
            values = [self.temp[self.index(x, y, z)] for x in range(mx) for y in range(my)]
            means[z] = sum(values) / len(values)
        return means

# =============================================================================
# sw_axi_regs_test.py : unit tests of the AXI5 NI register block
# =============================================================================

import logging

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster

from unit_common import CLOCK_NS, Mismatches, make_rng, read_int

# -----------------------------------------------------------------------------
# Register map of the block datasheet
# -----------------------------------------------------------------------------
ERR_STATUS = 0x000
IRQ_ENABLE = 0x004
CNT_DECODE = 0x008
CNT_UNSUPPORTED = 0x00C
CNT_UNMATCHED = 0x010
FIRST_ERR_ADDR_LO = 0x014
FIRST_ERR_ADDR_HI = 0x018
FIRST_ERR_INFO = 0x01C
OUTSTANDING = 0x020
TAGS_IN_USE = 0x024

NAMES = {
    ERR_STATUS: "ERR_STATUS",
    IRQ_ENABLE: "IRQ_ENABLE",
    CNT_DECODE: "CNT_DECODE",
    CNT_UNSUPPORTED: "CNT_UNSUPPORTED",
    CNT_UNMATCHED: "CNT_UNMATCHED",
    FIRST_ERR_ADDR_LO: "FIRST_ERR_ADDR_LO",
    FIRST_ERR_ADDR_HI: "FIRST_ERR_ADDR_HI",
    FIRST_ERR_INFO: "FIRST_ERR_INFO",
    OUTSTANDING: "OUTSTANDING",
    TAGS_IN_USE: "TAGS_IN_USE",
}
MAPPED = sorted(NAMES)
READ_ONLY = (CNT_DECODE, CNT_UNSUPPORTED, CNT_UNMATCHED, FIRST_ERR_ADDR_LO, FIRST_ERR_ADDR_HI,
             FIRST_ERR_INFO, OUTSTANDING, TAGS_IN_USE)
WRITABLE = (ERR_STATUS, IRQ_ENABLE)

DECODE = 1
UNSUPPORTED = 2
UNMATCHED = 3
KINDS = (DECODE, UNSUPPORTED, UNMATCHED)
KIND_NAMES = {DECODE: "DECODE", UNSUPPORTED: "UNSUPPORTED", UNMATCHED: "UNMATCHED"}
COUNTER_OF = {DECODE: CNT_DECODE, UNSUPPORTED: CNT_UNSUPPORTED, UNMATCHED: CNT_UNMATCHED}
KIND_OF = {offset: kind for kind, offset in COUNTER_OF.items()}
STATUS_BITS = 0x7
COUNTER_MAX = 0xFFFF
FULL_STROBES = 0xF
WORD_MASK = 0xFFFFFFFF

# Report layout of sw_axi_err_t, low to high: addr, id, write, kind, valid
ADDR_W = 48
ID_W = 8

# Capture priority of the datasheet, first to last
SOURCES = ("rd_err_req_i", "wr_err_req_i", "rd_err_rsp_i", "wr_err_rsp_i")
WRITE_SOURCES = ("wr_err_req_i", "wr_err_rsp_i")
RESPONSE_SOURCES = ("rd_err_rsp_i", "wr_err_rsp_i")

USED_INPUTS = (("rd_records_used_i", 5), ("wr_records_used_i", 5), ("rd_tags_used_i", 6),
               ("wr_tags_used_i", 6), ("cpl_entries_used_i", 5))

SHORT_TIMEOUT = 200
LONG_TIMEOUT = 1000


# -----------------------------------------------------------------------------
# Error reports
# -----------------------------------------------------------------------------
class Report:
    def __init__(self, kind, write=0, ident=0, addr=0):
        self.kind = kind
        self.write = write
        self.ident = ident
        self.addr = addr

    def pack(self):
        word = self.addr & ((1 << ADDR_W) - 1)
        word |= (self.ident & ((1 << ID_W) - 1)) << ADDR_W
        word |= (self.write & 1) << (ADDR_W + ID_W)
        word |= self.kind << (ADDR_W + ID_W + 1)
        word |= 1 << (ADDR_W + ID_W + 3)
        return word

    def __repr__(self):
        return "%s(write %d, id 0x%02x, addr 0x%012x)" % (KIND_NAMES[self.kind], self.write,
                                                          self.ident, self.addr)


def unpack_report(word):
    if not (word >> (ADDR_W + ID_W + 3)) & 1:
        return None
    return Report((word >> (ADDR_W + ID_W + 1)) & 0x3, (word >> (ADDR_W + ID_W)) & 1,
                  (word >> ADDR_W) & ((1 << ID_W) - 1), word & ((1 << ADDR_W) - 1))


def random_report(rng, source, kind=None):
    """A report as its source would raise it: an unmatched one carries the
    tag as ID and the source node as address."""
    if kind is None:
        kind = UNMATCHED if source in RESPONSE_SOURCES else rng.choice((DECODE, UNSUPPORTED))
    write = int(source in WRITE_SOURCES)
    if kind == UNMATCHED:
        return Report(kind, write, rng.getrandbits(5), rng.getrandbits(8))
    return Report(kind, write, rng.getrandbits(ID_W), rng.getrandbits(ADDR_W))


def idle_word(rng):
    """Valid low with the other fields random, which must count for nothing."""
    return rng.getrandbits(ADDR_W + ID_W + 3)


# -----------------------------------------------------------------------------
# Reference model
# -----------------------------------------------------------------------------
def access_error(offset, write, strobes):
    if offset not in NAMES:
        return True
    if write and offset in READ_ONLY:
        return True
    return bool(write and strobes != FULL_STROBES)


class RegisterModel:
    """Register block state after each rising edge, stepped with the inputs
    of the cycle before it."""

    def __init__(self):
        self.cover = {"w1c_meets_report": 0, "reports_same_kind": 0, "capture_of_several": 0,
                      "rearm": 0, "held_by_report": 0, "saturated_add": 0, "refused": 0}
        self.reset()

    def reset(self):
        self.status = 0
        self.enable = 0
        self.counters = {kind: 0 for kind in KINDS}
        self.capture = None
        self.setup_q = False
        self.offset_q = 0
        self.write_q = False
        self.error_q = False
        self.prdata_q = 0

    def irq(self):
        return int((self.status & self.enable) != 0)

    def value(self, offset, used):
        capture = self.capture
        if offset == ERR_STATUS:
            return self.status
        if offset == IRQ_ENABLE:
            return self.enable
        if offset in KIND_OF:
            return self.counters[KIND_OF[offset]]
        if offset == FIRST_ERR_ADDR_LO:
            return capture.addr & WORD_MASK if capture else 0
        if offset == FIRST_ERR_ADDR_HI:
            return (capture.addr >> 32) & 0xFFFF if capture else 0
        if offset == FIRST_ERR_INFO:
            if not capture:
                return 0
            return capture.ident | (capture.kind << 8) | (capture.write << 16) | (1 << 31)
        if offset == OUTSTANDING:
            return (used["rd_records_used_i"] | (used["wr_records_used_i"] << 8)
                    | (used["cpl_entries_used_i"] << 16))
        if offset == TAGS_IN_USE:
            return used["rd_tags_used_i"] | (used["wr_tags_used_i"] << 8)
        return 0

    def step(self, bus, reports, used):
        setup = bus["psel"] and not bus["penable"]
        access = bus["psel"] and bus["penable"] and self.setup_q
        write_now = access and self.write_q and not self.error_q
        if access and self.error_q:
            self.cover["refused"] += 1

        # Read data and error flag of the setup cycle, from the state before the edge
        if setup:
            offset = bus["paddr"] & 0xFFC
            error = access_error(offset, bus["pwrite"], bus["pstrb"])
            setup_d = (offset, bool(bus["pwrite"]), error, self.value(offset, used))

        # Reports of the cycle
        valid = [report for report in reports if report is not None]
        raised = 0
        for kind in KINDS:
            count = sum(1 for report in valid if report.kind == kind)
            if count:
                raised |= 1 << (kind - 1)
            if count > 1:
                self.cover["reports_same_kind"] += 1
            if count and self.counters[kind] + count > COUNTER_MAX:
                self.cover["saturated_add"] += 1
            self.counters[kind] = min(COUNTER_MAX, self.counters[kind] + count)

        # Status, enable and capture
        status = self.status
        clear_write = write_now and self.offset_q == ERR_STATUS
        if clear_write:
            if bus["pwdata"] & raised & self.status:
                self.cover["w1c_meets_report"] += 1
            status &= ~bus["pwdata"]
        status = (status | raised) & STATUS_BITS
        if write_now and self.offset_q == IRQ_ENABLE:
            self.enable = bus["pwdata"] & STATUS_BITS
        if clear_write and status == 0:
            self.capture = None
            self.cover["rearm"] += 1
        elif clear_write and not self.status & ~bus["pwdata"] & STATUS_BITS:
            self.cover["held_by_report"] += 1
        if self.capture is None and valid:
            self.capture = valid[0]
            if len(valid) > 1:
                self.cover["capture_of_several"] += 1

        self.status = status
        if setup:
            self.offset_q, self.write_q, self.error_q, self.prdata_q = setup_d
        self.setup_q = bool(setup)


# -----------------------------------------------------------------------------
# Bench: drivers, monitor and model
# -----------------------------------------------------------------------------
class Access:
    def __init__(self, offset, write, data, prdata, pslverr):
        self.offset = offset
        self.write = write
        self.data = data
        self.prdata = prdata
        self.pslverr = pslverr


class Bench:
    def __init__(self, dut, name):
        self.dut = dut
        self.name = name
        self.rng = make_rng(name)
        self.check = Mismatches(dut._log, name)
        self.model = RegisterModel()
        self.accesses = []
        self.cycle = 0
        self.apb = None
        self.in_reset = True
        self.first_cycles = []

    # Start and reset
    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        self.drive_bus_idle()
        self.idle_reports()
        self.drive_used({name: 0 for name, _ in USED_INPUTS})
        await Timer(1, unit="ns")
        Clock(dut.clk_i, CLOCK_NS, unit="ns").start()
        await RisingEdge(dut.clk_i)
        cocotb.start_soon(self.monitor())
        self.apb = ApbMaster(ApbBus(dut, "apb"), dut.clk_i)
        self.apb.log.setLevel(logging.WARNING)

        # PSLVERR is compared by the monitor for every access against the model
        self.apb.pslverr_present = False
        await ClockCycles(dut.clk_i, 4)
        await self.release_reset()

    async def after_edge(self):
        await RisingEdge(self.dut.clk_i)
        await Timer(1, unit="ns")

    async def assert_reset(self, align=True):
        """Asserts reset just after a rising edge, away from the monitor's
        sampling point; without align, the caller is already at an edge."""
        if align:
            await self.after_edge()
        else:
            await Timer(1, unit="ns")
        self.dut.rst_ni.value = 0
        await RisingEdge(self.dut.clk_i)

    async def release_reset(self, wait=True):
        """Releases reset just after an edge, so that the next cycle is the
        first out of reset; returns at the end of that cycle, or at once."""
        await self.after_edge()
        self.dut.rst_ni.value = 1
        if wait:
            await RisingEdge(self.dut.clk_i)

    # Input drivers, used right after a rising edge
    def drive_bus_idle(self):
        dut = self.dut
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 0
        dut.apb_paddr.value = 0
        dut.apb_pwdata.value = 0
        dut.apb_pstrb.value = 0
        dut.apb_pprot.value = 0

    def drive_reports(self, reports):
        for source in SOURCES:
            report = reports.get(source)
            if report is None:
                getattr(self.dut, source).value = idle_word(self.rng)
            else:
                getattr(self.dut, source).value = report.pack()

    def idle_reports(self):
        self.drive_reports({})

    def drive_used(self, used):
        for name, _ in USED_INPUTS:
            getattr(self.dut, name).value = used[name]

    def random_used(self):
        used = {name: self.rng.getrandbits(width) for name, width in USED_INPUTS}
        self.drive_used(used)
        return used

    async def report(self, reports, cycles=1):
        """Presents the reports for the given number of cycles."""
        for _ in range(cycles):
            self.drive_reports(reports)
            await RisingEdge(self.dut.clk_i)
        self.idle_reports()

    # Monitor, in the middle of every cycle
    async def monitor(self):
        dut = self.dut
        model = self.model
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            pready = read_int(dut.apb_pready)
            pslverr = read_int(dut.apb_pslverr)
            irq = read_int(dut.irq_o)
            if not read_int(dut.rst_ni):
                self.check.check(pready == 0, "cycle %d: PREADY high in reset" % self.cycle)
                self.check.check(pslverr == 0, "cycle %d: PSLVERR high in reset" % self.cycle)
                self.check.check(irq == 0, "cycle %d: irq_o high in reset" % self.cycle)
                model.reset()
                self.in_reset = True
                continue

            # PREADY comes from a flop reset low, so it is first high in the
            # second cycle out of reset; test_regs_reset checks the first
            if self.in_reset:
                self.first_cycles.append((self.cycle, pready))
                self.in_reset = False
            else:
                self.check.check(pready == 1, "cycle %d: PREADY low out of reset" % self.cycle)
            self.check.check(irq == model.irq(),
                             "cycle %d: irq_o %d, expected %d (ERR_STATUS 0x%x, IRQ_ENABLE 0x%x)"
                             % (self.cycle, irq, model.irq(), model.status, model.enable))

            bus = {name: read_int(getattr(dut, "apb_" + name))
                   for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb")}
            if bus["psel"] and bus["penable"] and model.setup_q:
                name = NAMES.get(model.offset_q, "unmapped 0x%03x" % model.offset_q)
                self.check.check(pslverr == int(model.error_q),
                                 "cycle %d: %s of %s, PSLVERR %d, expected %d" %
                                 (self.cycle, "write" if model.write_q else "read", name,
                                  pslverr, int(model.error_q)))
                prdata = None
                if not model.write_q:
                    prdata = read_int(dut.apb_prdata)
                    self.check.check(prdata == model.prdata_q,
                                     "cycle %d: read of %s gave 0x%08x, expected 0x%08x" %
                                     (self.cycle, name, prdata, model.prdata_q))
                self.accesses.append(Access(model.offset_q, model.write_q, bus["pwdata"], prdata,
                                            pslverr))
            elif not (bus["psel"] and bus["penable"]):
                self.check.check(pslverr == 0,
                                 "cycle %d: PSLVERR high outside an access phase" % self.cycle)

            reports = [unpack_report(read_int(getattr(dut, source))) for source in SOURCES]
            used = {name: read_int(getattr(dut, name)) for name, _ in USED_INPUTS}
            model.step(bus, reports, used)

    # APB through the cocotbext-apb master
    async def apb_done(self):
        """Waits for the master to finish, and returns a little after the
        closing edge, so that the master's own idle values are already driven
        when other drivers take over."""
        await self.apb.wait()
        await RisingEdge(self.dut.clk_i)
        await Timer(1, unit="ns")

    async def read(self, address, prot=0):
        count = len(self.accesses)
        self.apb.read_nowait(address, prot=prot)
        await self.apb_done()
        return self.accesses[count]

    async def write(self, address, data, strobes=FULL_STROBES, prot=0):
        count = len(self.accesses)
        self.apb.write_nowait(address, data, strb=strobes, prot=prot)
        await self.apb_done()
        return self.accesses[count]

    async def expect(self, offset, value, text=""):
        """Reads a register and compares it with a value worked from the datasheet."""
        access = await self.read(offset)
        self.check.check(access.pslverr == 0 and access.prdata == value,
                         "%s%s read 0x%08x (PSLVERR %d), expected 0x%08x" %
                         (text + ": " if text else "", NAMES[offset], access.prdata or 0,
                          access.pslverr, value))
        return access.prdata

    # APB driven cycle by cycle
    async def raw_transfer(self, address, write, data=0, strobes=FULL_STROBES, prot=0,
                           setup_reports=None, access_reports=None, extra_access=0,
                           access_used=None):
        """Setup and access phase at exact cycles, with reports of either cycle."""
        dut = self.dut
        count = len(self.accesses)
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = int(write)
        dut.apb_paddr.value = address
        dut.apb_pwdata.value = data if write else self.rng.getrandbits(32)
        dut.apb_pstrb.value = strobes
        dut.apb_pprot.value = prot
        self.drive_reports(setup_reports or {})
        await RisingEdge(dut.clk_i)
        dut.apb_penable.value = 1
        self.drive_reports(access_reports or {})
        if access_used is not None:
            self.drive_used(access_used)
        await RisingEdge(dut.clk_i)
        self.idle_reports()
        for _ in range(extra_access):
            await RisingEdge(dut.clk_i)
        self.drive_bus_idle()
        return self.accesses[count] if len(self.accesses) > count else None

    async def lone_access(self, address, write, data=0, strobes=FULL_STROBES):
        """An access phase that no setup phase precedes."""
        dut = self.dut
        dut.apb_psel.value = 1
        dut.apb_penable.value = 1
        dut.apb_pwrite.value = int(write)
        dut.apb_paddr.value = address
        dut.apb_pwdata.value = data
        dut.apb_pstrb.value = strobes
        await RisingEdge(dut.clk_i)
        self.drive_bus_idle()

    async def finish(self, cover=()):
        await ClockCycles(self.dut.clk_i, 2)
        self.dut._log.info("%s: model cover %s", self.name, self.model.cover)
        for point in cover:
            self.check.check(self.model.cover[point] > 0, "cover point %s not reached" % point)
        self.check.finish()


async def read_all(bench):
    for offset in MAPPED:
        await bench.read(offset)


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test(timeout_time=SHORT_TIMEOUT, timeout_unit="us")
async def test_regs_reset_values(dut):
    """Every register reads zero out of reset, and access types hold."""
    bench = Bench(dut, "reset_values")
    await bench.start()
    for offset in MAPPED:
        await bench.expect(offset, 0, "out of reset")

    # Read-only registers refuse a write and keep their value
    for offset in READ_ONLY:
        access = await bench.write(offset, WORD_MASK)
        bench.check.check(access.pslverr == 1, "write to read-only %s without PSLVERR" %
                          NAMES[offset])
        await bench.expect(offset, 0, "after a refused write")

    # IRQ_ENABLE is read-write over bits 2:0
    for value in (0x7, 0x0, 0x5, 0x2, WORD_MASK, 0xFFFFFFF8):
        access = await bench.write(IRQ_ENABLE, value)
        bench.check.check(access.pslverr == 0, "write to IRQ_ENABLE with PSLVERR")
        await bench.expect(IRQ_ENABLE, value & STATUS_BITS, "written 0x%08x" % value)

    # ERR_STATUS clears on one and cannot be set by a write
    access = await bench.write(ERR_STATUS, WORD_MASK)
    bench.check.check(access.pslverr == 0, "write to ERR_STATUS with PSLVERR")
    await bench.expect(ERR_STATUS, 0, "all ones written with no report")
    await bench.write(IRQ_ENABLE, 0)
    await bench.finish()


@cocotb.test(timeout_time=SHORT_TIMEOUT, timeout_unit="us")
async def test_regs_bad_access(dut):
    """Unmapped addresses, read-only writes and partial strobes get PSLVERR and no effect."""
    bench = Bench(dut, "bad_access")
    await bench.start()
    check = bench.check

    # Every word of the 4 KB space, with all four low address bits
    for word in range(0, 0x1000, 4):
        access = await bench.read(word | bench.rng.randrange(4), prot=bench.rng.getrandbits(3))
        mapped = word in NAMES
        check.check(access.pslverr == int(not mapped),
                    "read of 0x%03x: PSLVERR %d" % (word, access.pslverr))
        if not mapped:
            check.check(access.prdata == 0, "read of unmapped 0x%03x gave 0x%08x" %
                        (word, access.prdata))

    # Set a status bit and an enable, then try to disturb them
    await bench.report({"rd_err_req_i": Report(DECODE, 0, 0x11, 0x1234)})
    await bench.write(IRQ_ENABLE, 0x1)
    unaligned = [bench.rng.randrange(0x028, 0x1000) for _ in range(8)]
    for word in list(range(0x028, 0x1000, 4)) + unaligned:
        access = await bench.write(word, WORD_MASK)
        check.check(access.pslverr == 1, "write to unmapped 0x%03x without PSLVERR" % word)
    for strobes in range(FULL_STROBES):
        access = await bench.write(ERR_STATUS, WORD_MASK, strobes=strobes)
        check.check(access.pslverr == 1, "ERR_STATUS write with PSTRB 0x%x without PSLVERR" %
                    strobes)
        access = await bench.write(IRQ_ENABLE, 0x6, strobes=strobes)
        check.check(access.pslverr == 1, "IRQ_ENABLE write with PSTRB 0x%x without PSLVERR" %
                    strobes)
        access = await bench.write(CNT_DECODE, 0, strobes=strobes)
        check.check(access.pslverr == 1, "CNT_DECODE write with PSTRB 0x%x without PSLVERR" %
                    strobes)
    await bench.expect(ERR_STATUS, 0x1, "after refused writes")
    await bench.expect(IRQ_ENABLE, 0x1, "after refused writes")
    await bench.expect(CNT_DECODE, 1, "after refused writes")
    check.check(read_int(dut.irq_o) == 1, "irq_o low with DECODE set and enabled")

    # Reads ignore PSTRB, and address bits 1:0 and PPROT on writes
    for strobes in (0x0, 0x5, 0xF):
        access = await bench.raw_transfer(ERR_STATUS, False, strobes=strobes)
        check.check(access.pslverr == 0 and access.prdata == 0x1,
                    "read of ERR_STATUS with PSTRB 0x%x: PSLVERR %d, 0x%08x" %
                    (strobes, access.pslverr, access.prdata))
    access = await bench.write(IRQ_ENABLE | 0x3, 0x3, prot=0x7)
    check.check(access.pslverr == 0, "IRQ_ENABLE write at 0x007 with PSLVERR")
    await bench.expect(IRQ_ENABLE, 0x3, "written at 0x007")
    access = await bench.write(ERR_STATUS | 0x2, 0x1, prot=0x5)
    await bench.expect(ERR_STATUS, 0, "cleared at 0x002")
    await bench.write(IRQ_ENABLE, 0)
    await bench.finish(cover=("refused",))


@cocotb.test(timeout_time=SHORT_TIMEOUT, timeout_unit="us")
async def test_regs_counters(dut):
    """Each counter counts each source, each kind, with status bits set."""
    bench = Bench(dut, "counters")
    await bench.start()
    expected = {kind: 0 for kind in KINDS}
    for source in SOURCES:
        for kind in KINDS:
            times = bench.rng.randrange(1, 6)
            for _ in range(times):
                await bench.report({source: random_report(bench.rng, source, kind)})
                await ClockCycles(dut.clk_i, bench.rng.randrange(2))
            expected[kind] += times
            text = "%d %s reports on %s" % (times, KIND_NAMES[kind], source)
            for other in KINDS:
                await bench.expect(COUNTER_OF[other], expected[other], text)
            await bench.expect(ERR_STATUS, 1 << (kind - 1), text)
            await bench.write(ERR_STATUS, STATUS_BITS)

    # Reports on consecutive cycles, one source
    for source in SOURCES:
        kind = DECODE if source not in RESPONSE_SOURCES else UNMATCHED
        await bench.report({source: random_report(bench.rng, source, kind)}, cycles=37)
        expected[kind] += 37
        await bench.expect(COUNTER_OF[kind], expected[kind], "37 back-to-back on " + source)
    await bench.finish()


@cocotb.test(timeout_time=SHORT_TIMEOUT, timeout_unit="us")
async def test_regs_same_cycle_reports(dut):
    """Two to four reports of one kind in one cycle each count."""
    bench = Bench(dut, "same_cycle_reports")
    await bench.start()
    expected = {kind: 0 for kind in KINDS}
    rng = bench.rng

    # Every pair, triple and the full set of sources, for every kind
    for mask in range(1, 16):
        sources = [source for index, source in enumerate(SOURCES) if mask >> index & 1]
        if len(sources) < 2:
            continue
        for kind in KINDS:
            await bench.report({source: random_report(rng, source, kind) for source in sources})
            expected[kind] += len(sources)
            await bench.expect(COUNTER_OF[kind], expected[kind],
                               "%s from %s in one cycle" % (KIND_NAMES[kind], sources))

    # Read and write paths of the datasheet's own case
    await bench.report({"rd_err_req_i": random_report(rng, "rd_err_req_i", UNSUPPORTED),
                        "wr_err_req_i": random_report(rng, "wr_err_req_i", UNSUPPORTED)})
    expected[UNSUPPORTED] += 2
    await bench.report({"rd_err_rsp_i": random_report(rng, "rd_err_rsp_i"),
                        "wr_err_rsp_i": random_report(rng, "wr_err_rsp_i")})
    expected[UNMATCHED] += 2
    for kind in KINDS:
        await bench.expect(COUNTER_OF[kind], expected[kind], "read and write path together")

    # Three kinds at once
    await bench.report({"rd_err_req_i": random_report(rng, "rd_err_req_i", DECODE),
                        "wr_err_req_i": random_report(rng, "wr_err_req_i", UNSUPPORTED),
                        "rd_err_rsp_i": random_report(rng, "rd_err_rsp_i"),
                        "wr_err_rsp_i": random_report(rng, "wr_err_rsp_i", DECODE)})
    expected[DECODE] += 2
    expected[UNSUPPORTED] += 1
    expected[UNMATCHED] += 1
    for kind in KINDS:
        await bench.expect(COUNTER_OF[kind], expected[kind], "all kinds in one cycle")
    await bench.expect(ERR_STATUS, STATUS_BITS, "all kinds in one cycle")
    await bench.finish(cover=("reports_same_kind",))


async def fill(bench, plan, cycles):
    """Presents the planned kinds on their sources for the given cycles."""
    rng = bench.rng
    for _ in range(cycles):
        bench.drive_reports({source: random_report(rng, source, kind)
                             for source, kind in plan.items()})
        await RisingEdge(bench.dut.clk_i)
    bench.idle_reports()


@cocotb.test(timeout_time=LONG_TIMEOUT, timeout_unit="us")
async def test_regs_saturation(dut):
    """Counters stop at 0xFFFF, also when several reports cross the limit at once."""
    bench = Bench(dut, "saturation")
    await bench.start()

    # DECODE and UNMATCHED two a cycle, UNSUPPORTED four a cycle, up to 0xFFFC
    split = {"rd_err_req_i": DECODE, "wr_err_req_i": DECODE, "rd_err_rsp_i": UNMATCHED,
             "wr_err_rsp_i": UNMATCHED}
    await fill(bench, split, 0x4000)
    await bench.expect(CNT_DECODE, 0x8000, "half way")
    await bench.expect(CNT_UNMATCHED, 0x8000, "half way")
    await fill(bench, split, 0x3FFE)
    await bench.expect(CNT_DECODE, 0xFFFC)
    await bench.expect(CNT_UNMATCHED, 0xFFFC)
    await fill(bench, {source: UNSUPPORTED for source in SOURCES}, 0x3FFF)
    await bench.expect(CNT_UNSUPPORTED, 0xFFFC)

    # DECODE: 0xFFFC + 2 + 2 lands on the limit, then two more stay there
    await fill(bench, {"rd_err_req_i": DECODE, "wr_err_req_i": DECODE}, 1)
    await bench.expect(CNT_DECODE, 0xFFFE)
    await fill(bench, {"rd_err_req_i": DECODE, "wr_err_req_i": DECODE}, 1)
    await bench.expect(CNT_DECODE, 0xFFFF, "0xFFFE plus two")
    await fill(bench, {"rd_err_req_i": DECODE, "wr_err_req_i": DECODE}, 3)
    await bench.expect(CNT_DECODE, 0xFFFF, "held at the limit")

    # UNSUPPORTED: 0xFFFC + 1, then four at once from 0xFFFD
    await fill(bench, {"wr_err_req_i": UNSUPPORTED}, 1)
    await bench.expect(CNT_UNSUPPORTED, 0xFFFD)
    await fill(bench, {source: UNSUPPORTED for source in SOURCES}, 1)
    await bench.expect(CNT_UNSUPPORTED, 0xFFFF, "0xFFFD plus four")
    await fill(bench, {source: UNSUPPORTED for source in SOURCES}, 5)
    await bench.expect(CNT_UNSUPPORTED, 0xFFFF, "held at the limit")

    # UNMATCHED: one at a time to the limit and one past it
    await fill(bench, {"rd_err_rsp_i": UNMATCHED}, 3)
    await bench.expect(CNT_UNMATCHED, 0xFFFF, "0xFFFC plus three")
    await fill(bench, {"wr_err_rsp_i": UNMATCHED}, 1)
    await bench.expect(CNT_UNMATCHED, 0xFFFF, "0xFFFF plus one")

    # A full counter still sets its status bit and the interrupt
    await bench.write(ERR_STATUS, STATUS_BITS)
    await bench.write(IRQ_ENABLE, 1 << (UNMATCHED - 1))
    await bench.expect(ERR_STATUS, 0)
    await fill(bench, {"wr_err_rsp_i": UNMATCHED}, 1)
    await bench.expect(ERR_STATUS, 1 << (UNMATCHED - 1), "report at a full counter")
    bench.check.check(read_int(dut.irq_o) == 1, "irq_o low after a report at a full counter")
    for kind in KINDS:
        await bench.expect(COUNTER_OF[kind], 0xFFFF, "end")
    await bench.finish(cover=("saturated_add",))


def capture_words(report):
    if report is None:
        return (0, 0, 0)
    return (report.addr & WORD_MASK, (report.addr >> 32) & 0xFFFF,
            report.ident | (report.kind << 8) | (report.write << 16) | (1 << 31))


async def expect_capture(bench, report, text):
    low, high, info = capture_words(report)
    await bench.expect(FIRST_ERR_ADDR_LO, low, text)
    await bench.expect(FIRST_ERR_ADDR_HI, high, text)
    await bench.expect(FIRST_ERR_INFO, info, text)


@cocotb.test(timeout_time=SHORT_TIMEOUT, timeout_unit="us")
async def test_regs_first_error(dut):
    """Capture of the first report, held against later ones, re-armed by a clearing write."""
    bench = Bench(dut, "first_error")
    await bench.start()
    rng = bench.rng

    await expect_capture(bench, None, "out of reset")

    # Each source and kind as the first report, with later reports ignored
    for source in SOURCES:
        for kind in KINDS:
            first = random_report(rng, source, kind)
            await bench.report({source: first})
            await expect_capture(bench, first, "first %r on %s" % (first, source))
            later = {other: random_report(rng, other) for other in SOURCES}
            await bench.report(later, cycles=3)
            await expect_capture(bench, first, "after later reports")
            await bench.write(ERR_STATUS, STATUS_BITS)
            await expect_capture(bench, None, "after the clearing write")

    # Full-width fields: top ID, address bits 47:32, write bit
    first = Report(UNSUPPORTED, 1, 0xFF, 0xFEDC_BA98_7654)
    await bench.report({"wr_err_req_i": first})
    await expect_capture(bench, first, "full-width fields")

    # A partial clear leaves a bit set, so the capture holds
    await bench.report({"rd_err_rsp_i": random_report(rng, "rd_err_rsp_i")})
    await bench.write(ERR_STATUS, 1 << (UNSUPPORTED - 1))
    await bench.expect(ERR_STATUS, 1 << (UNMATCHED - 1), "partial clear")
    await expect_capture(bench, first, "after a partial clear")
    await bench.write(ERR_STATUS, 0)
    await expect_capture(bench, first, "after a write of zero")
    await bench.write(ERR_STATUS, 1 << (UNMATCHED - 1))
    await expect_capture(bench, None, "after the last bit was cleared")

    # Every subset of simultaneous reports into an armed capture
    for mask in range(1, 16):
        reports = {source: random_report(rng, source, rng.choice(KINDS))
                   for index, source in enumerate(SOURCES) if mask >> index & 1}
        winner = [reports[source] for source in SOURCES if source in reports][0]
        await bench.report(reports)
        await expect_capture(bench, winner, "simultaneous reports on %s" % sorted(reports))
        await bench.write(ERR_STATUS, STATUS_BITS)

    # A refused clearing write does not re-arm
    first = random_report(rng, "rd_err_req_i")
    await bench.report({"rd_err_req_i": first})
    await bench.write(ERR_STATUS, STATUS_BITS, strobes=0x7)
    await expect_capture(bench, first, "after a partial-strobe clear")
    await bench.write(ERR_STATUS, STATUS_BITS)
    await bench.finish(cover=("rearm", "capture_of_several"))


@cocotb.test(timeout_time=SHORT_TIMEOUT, timeout_unit="us")
async def test_regs_interrupt(dut):
    """irq_o against every status and enable pattern, cleared by W1C or by the enable."""
    bench = Bench(dut, "interrupt")
    await bench.start()
    check = bench.check
    rng = bench.rng
    sources_of = {DECODE: "rd_err_req_i", UNSUPPORTED: "wr_err_req_i",
                  UNMATCHED: "rd_err_rsp_i"}
    for enable in range(8):
        for status in range(8):
            await bench.write(IRQ_ENABLE, enable)
            reports = {sources_of[kind]: random_report(rng, sources_of[kind], kind)
                       for kind in KINDS if status >> (kind - 1) & 1}
            await bench.report(reports)
            await bench.expect(ERR_STATUS, status)
            await FallingEdge(dut.clk_i)
            check.check(read_int(dut.irq_o) == int(status & enable != 0),
                        "irq_o %d with status 0x%x, enable 0x%x" %
                        (read_int(dut.irq_o), status, enable))
            await RisingEdge(dut.clk_i)

            # Clear the enabled bits one at a time
            for kind in KINDS:
                await bench.write(ERR_STATUS, 1 << (kind - 1))
            await bench.expect(ERR_STATUS, 0)
            check.check(read_int(dut.irq_o) == 0, "irq_o high after clearing every bit")

    # Enable written while the status is set
    await bench.report({"wr_err_rsp_i": random_report(rng, "wr_err_rsp_i")})
    await bench.write(IRQ_ENABLE, 1 << (UNMATCHED - 1))
    check.check(read_int(dut.irq_o) == 1, "irq_o low after enabling a set bit")
    await bench.write(IRQ_ENABLE, 0)
    check.check(read_int(dut.irq_o) == 0, "irq_o high after disabling")
    await bench.write(ERR_STATUS, STATUS_BITS)
    await bench.finish()


@cocotb.test(timeout_time=SHORT_TIMEOUT, timeout_unit="us")
async def test_regs_w1c_meets_report(dut):
    """A clearing write and a report of the same kind in the access cycle: the bit stays."""
    bench = Bench(dut, "w1c_meets_report")
    await bench.start()
    check = bench.check
    rng = bench.rng
    await bench.write(IRQ_ENABLE, STATUS_BITS)

    for kind in KINDS:
        bit = 1 << (kind - 1)
        source = "rd_err_rsp_i" if kind == UNMATCHED else "wr_err_req_i"
        first = random_report(rng, source, kind)
        await bench.report({source: first})
        second = random_report(rng, source, kind)
        await bench.raw_transfer(ERR_STATUS, True, STATUS_BITS,
                                 access_reports={source: second})
        text = "W1C of %s meeting a %s report" % (KIND_NAMES[kind], KIND_NAMES[kind])
        await bench.expect(ERR_STATUS, bit, text)
        await bench.expect(COUNTER_OF[kind], 2, text)
        await expect_capture(bench, first, text + ", no re-arm")
        check.check(read_int(dut.irq_o) == 1, text + ": irq_o low")

        # The next clearing write finds no report and re-arms
        await bench.write(ERR_STATUS, bit)
        await bench.expect(ERR_STATUS, 0, "second W1C")
        await expect_capture(bench, None, "second W1C")

    # Two sources of one kind against the clear of that kind
    first = random_report(rng, "rd_err_req_i", DECODE)
    await bench.report({"rd_err_req_i": first})
    await bench.raw_transfer(ERR_STATUS, True, STATUS_BITS,
                             access_reports={"rd_err_req_i": random_report(rng, "rd_err_req_i",
                                                                           DECODE),
                                             "wr_err_req_i": random_report(rng, "wr_err_req_i",
                                                                           DECODE)})
    await bench.expect(ERR_STATUS, 1 << (DECODE - 1), "W1C meeting two DECODE reports")
    await bench.expect(CNT_DECODE, 5, "W1C meeting two DECODE reports")
    await expect_capture(bench, first, "W1C meeting two DECODE reports")
    await bench.write(ERR_STATUS, STATUS_BITS)

    # A report of another kind in the access cycle also keeps the capture
    first = random_report(rng, "rd_err_req_i", DECODE)
    await bench.report({"rd_err_req_i": first})
    await bench.raw_transfer(ERR_STATUS, True, 1 << (DECODE - 1),
                             access_reports={"wr_err_rsp_i": random_report(rng, "wr_err_rsp_i")})
    await bench.expect(ERR_STATUS, 1 << (UNMATCHED - 1), "W1C of DECODE meeting UNMATCHED")
    await expect_capture(bench, first, "W1C of DECODE meeting UNMATCHED")
    await bench.write(ERR_STATUS, STATUS_BITS)

    # A report into a clear ERR_STATUS during a clearing write is captured
    arrival = random_report(rng, "wr_err_req_i", UNSUPPORTED)
    await bench.raw_transfer(ERR_STATUS, True, STATUS_BITS,
                             access_reports={"wr_err_req_i": arrival})
    text = "report during a W1C of a clear register"
    await bench.expect(ERR_STATUS, 1 << (UNSUPPORTED - 1), text)
    await expect_capture(bench, arrival, text)
    await bench.write(ERR_STATUS, STATUS_BITS)

    # A report in the cycle after the access is a new report after the clear
    first = random_report(rng, "rd_err_req_i", DECODE)
    await bench.report({"rd_err_req_i": first})
    late = random_report(rng, "wr_err_req_i", DECODE)
    await bench.raw_transfer(ERR_STATUS, True, STATUS_BITS)
    await bench.report({"wr_err_req_i": late})
    await bench.expect(ERR_STATUS, 1 << (DECODE - 1), "report one cycle after the W1C")
    await expect_capture(bench, late, "report one cycle after the W1C")
    await bench.write(ERR_STATUS, STATUS_BITS)
    await bench.write(IRQ_ENABLE, 0)
    await bench.finish(cover=("w1c_meets_report", "held_by_report"))


@cocotb.test(timeout_time=SHORT_TIMEOUT, timeout_unit="us")
async def test_regs_outstanding(dut):
    """OUTSTANDING and TAGS_IN_USE follow their inputs of the setup cycle."""
    bench = Bench(dut, "outstanding")
    await bench.start()
    rng = bench.rng
    corners = [{name: (1 << width) - 1 for name, width in USED_INPUTS},
               {name: 0 for name, _ in USED_INPUTS}]
    for name, width in USED_INPUTS:
        corners.append({other: (1 << width) - 1 if other == name else 0
                        for other, _ in USED_INPUTS})
    for used in corners + [None] * 40:
        if used is None:
            used = bench.random_used()
        else:
            bench.drive_used(used)
        outstanding = (used["rd_records_used_i"] | used["wr_records_used_i"] << 8
                       | used["cpl_entries_used_i"] << 16)
        tags = used["rd_tags_used_i"] | used["wr_tags_used_i"] << 8
        await bench.expect(OUTSTANDING, outstanding, "inputs %s" % used)
        await bench.expect(TAGS_IN_USE, tags, "inputs %s" % used)

    # Inputs that change in the access cycle: the setup cycle's values count
    for _ in range(20):
        used = bench.random_used()
        after = {name: rng.getrandbits(width) for name, width in USED_INPUTS}
        access = await bench.raw_transfer(OUTSTANDING, False, access_used=after)
        expected = (used["rd_records_used_i"] | used["wr_records_used_i"] << 8
                    | used["cpl_entries_used_i"] << 16)
        bench.check.check(access.prdata == expected,
                          "OUTSTANDING 0x%08x with inputs changed in the access cycle, expected "
                          "0x%08x" % (access.prdata, expected))
        used = after
        after = {name: rng.getrandbits(width) for name, width in USED_INPUTS}
        access = await bench.raw_transfer(TAGS_IN_USE, False, access_used=after)
        expected = used["rd_tags_used_i"] | used["wr_tags_used_i"] << 8
        bench.check.check(access.prdata == expected,
                          "TAGS_IN_USE 0x%08x with inputs changed in the access cycle, expected "
                          "0x%08x" % (access.prdata, expected))
        bench.drive_used(after)

    # Writes are refused and change nothing
    access = await bench.write(OUTSTANDING, 0)
    bench.check.check(access.pslverr == 1, "write to OUTSTANDING without PSLVERR")
    await bench.finish()


@cocotb.test(timeout_time=SHORT_TIMEOUT, timeout_unit="us")
async def test_regs_apb_phases(dut):
    """Read data of the setup cycle, back-to-back transfers, write then read."""
    bench = Bench(dut, "apb_phases")
    await bench.start()
    check = bench.check
    rng = bench.rng

    # A read returns the value of its setup cycle, not of its access cycle
    first = random_report(rng, "rd_err_req_i", DECODE)
    access = await bench.raw_transfer(ERR_STATUS, False, access_reports={"rd_err_req_i": first})
    check.check(access.prdata == 0, "ERR_STATUS read with a report in its access cycle gave "
                "0x%08x, expected 0" % access.prdata)
    access = await bench.raw_transfer(CNT_DECODE, False, setup_reports={"rd_err_req_i": first})
    check.check(access.prdata == 1, "CNT_DECODE read with a report in its setup cycle gave "
                "0x%08x, expected 1" % access.prdata)
    await bench.expect(CNT_DECODE, 2)
    await bench.write(ERR_STATUS, STATUS_BITS)

    # Back-to-back transfers queued in the master, no idle cycle between them
    for _ in range(6):
        bench.apb.write_nowait(IRQ_ENABLE, rng.getrandbits(3))
        bench.apb.read_nowait(IRQ_ENABLE)
        bench.apb.read_nowait(rng.choice(MAPPED))
    await bench.apb_done()

    # Write then read in the next transfer sees the new value
    for value in range(8):
        await bench.raw_transfer(IRQ_ENABLE, True, value)
        access = await bench.raw_transfer(IRQ_ENABLE, False)
        check.check(access.prdata == value, "IRQ_ENABLE read right after writing 0x%x gave 0x%x"
                    % (value, access.prdata))
    await bench.write(IRQ_ENABLE, 0)
    await bench.finish()


@cocotb.test(timeout_time=SHORT_TIMEOUT, timeout_unit="us")
async def test_regs_reset(dut):
    """No access in reset, reset in mid-traffic, and accesses in the first cycle after it."""
    bench = Bench(dut, "reset")
    await bench.start()
    check = bench.check
    rng = bench.rng

    # Load every register, then reset with a write cut in its access phase
    await bench.write(IRQ_ENABLE, STATUS_BITS)
    await bench.report({source: random_report(rng, source) for source in SOURCES}, cycles=5)
    bench.random_used()
    await read_all(bench)
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 1
    dut.apb_paddr.value = IRQ_ENABLE
    dut.apb_pwdata.value = 0x5
    dut.apb_pstrb.value = FULL_STROBES
    await RisingEdge(dut.clk_i)
    dut.apb_penable.value = 1
    await bench.assert_reset(align=False)

    # In reset: the access is held, reports arrive, PREADY stays low. The
    # master gives up the transfer before reset ends.
    for _ in range(4):
        bench.drive_reports({source: random_report(rng, source) for source in SOURCES})
        await RisingEdge(dut.clk_i)
    bench.drive_bus_idle()
    bench.idle_reports()
    await RisingEdge(dut.clk_i)
    await bench.release_reset()
    bench.drive_used({name: 0 for name, _ in USED_INPUTS})
    for offset in MAPPED:
        await bench.expect(offset, 0, "after a reset in mid-traffic")

    # Accesses begun in the first cycle after reset, completed in the second
    for case in range(3):
        await bench.write(IRQ_ENABLE, STATUS_BITS)
        await bench.report({"rd_err_req_i": random_report(rng, "rd_err_req_i")})
        await bench.assert_reset()
        await ClockCycles(dut.clk_i, 2)
        await bench.release_reset(wait=False)
        if case == 0:
            access = await bench.raw_transfer(IRQ_ENABLE, False)
            check.check(access is not None and access.pslverr == 0 and access.prdata == 0,
                        "read in the first cycle after reset")
        elif case == 1:
            await bench.raw_transfer(IRQ_ENABLE, True, 0x2)
            await bench.expect(IRQ_ENABLE, 0x2, "write in the first cycle after reset")
        else:
            report = random_report(rng, "wr_err_rsp_i")
            await bench.report({"wr_err_rsp_i": report})
            await bench.expect(CNT_UNMATCHED, 1, "report in the first cycle after reset")
            await expect_capture(bench, report, "report in the first cycle after reset")
        await bench.expect(CNT_DECODE, 0, "counter after reset")

    # PREADY is low in the first cycle after every reset
    for cycle, pready in bench.first_cycles:
        check.check(pready == 0, "cycle %d: PREADY high in the first cycle after reset"
                    % cycle)
    check.check(len(bench.first_cycles) >= 5, "only %d reset releases seen"
                % len(bench.first_cycles))

    # A complete transfer presented wholly in reset has no effect
    await bench.assert_reset()
    for offset, data in ((IRQ_ENABLE, STATUS_BITS), (ERR_STATUS, STATUS_BITS)):
        await bench.raw_transfer(offset, True, data,
                                 setup_reports={"rd_err_req_i": random_report(rng,
                                                                              "rd_err_req_i")})
    await bench.release_reset()
    await bench.expect(IRQ_ENABLE, 0, "write presented in reset")
    await bench.expect(CNT_DECODE, 0, "report presented in reset")
    await bench.finish()


async def random_reports(bench, rng, density, stop):
    """Random reports and in-use counts in every cycle until stopped."""
    while not stop["done"]:
        reports = {}
        for source in SOURCES:
            if rng.random() < density:
                kind = rng.choice(KINDS) if rng.random() < 0.1 else None
                reports[source] = random_report(rng, source, kind)
        bench.drive_reports(reports)
        if rng.random() < 0.3:
            bench.random_used()
        await RisingEdge(bench.dut.clk_i)
    bench.idle_reports()


def random_operation(bench, rng):
    """Queues one firmware-like access in the master."""
    choice = rng.random()
    if choice < 0.45:
        offset = rng.choice(MAPPED) if rng.random() < 0.9 else rng.randrange(0x028, 0x1000, 4)
        bench.apb.read_nowait(offset | rng.randrange(4), prot=rng.getrandbits(3))
    elif choice < 0.65:
        mask = STATUS_BITS if rng.random() < 0.5 else rng.getrandbits(32)
        bench.apb.write_nowait(ERR_STATUS, mask)
    elif choice < 0.8:
        bench.apb.write_nowait(IRQ_ENABLE, rng.getrandbits(32))
    elif choice < 0.9:
        offset = rng.choice(MAPPED)
        strobes = rng.getrandbits(4) if rng.random() < 0.5 else FULL_STROBES
        bench.apb.write_nowait(offset, rng.getrandbits(32), strb=strobes)
    else:
        bench.apb.write_nowait(rng.randrange(0x028, 0x1000, 4), rng.getrandbits(32))


async def random_streams(bench, name, lone):
    """Random firmware accesses against random reports, on three fixed streams."""
    dut = bench.dut
    for stream in range(3):
        rng = make_rng("%s:%d" % (name, stream))
        density = (0.02, 0.1, 0.4)[stream]
        stop = {"done": False}
        reporter = cocotb.start_soon(random_reports(bench, rng, density, stop))
        for burst in range(60):
            for _ in range(rng.randrange(1, 30)):
                random_operation(bench, rng)
            await bench.apb_done()
            if lone and rng.random() < 0.3:
                if rng.random() < 0.5:
                    await bench.lone_access(rng.choice(WRITABLE), True, rng.getrandbits(32))
                else:
                    await bench.raw_transfer(rng.choice(WRITABLE), True, rng.getrandbits(32),
                                             extra_access=rng.randrange(1, 3))
            elif rng.random() < 0.2:
                await bench.raw_transfer(rng.choice(MAPPED), rng.random() < 0.5,
                                         rng.choice((STATUS_BITS, rng.getrandbits(32))))
            await ClockCycles(dut.clk_i, rng.randrange(3))
            if burst == 30:
                await bench.assert_reset()
                await ClockCycles(dut.clk_i, rng.randrange(3))
                await bench.release_reset()
        stop["done"] = True
        await reporter
        await read_all(bench)
    dut._log.info("%s: %d accesses checked", name, len(bench.accesses))


@cocotb.test(timeout_time=LONG_TIMEOUT, timeout_unit="us")
async def test_regs_random(dut):
    """Random firmware accesses against random reports, on three fixed streams."""
    bench = Bench(dut, "random")
    await bench.start()
    await random_streams(bench, "random", lone=False)
    await bench.finish(cover=("w1c_meets_report", "held_by_report", "reports_same_kind",
                              "capture_of_several", "rearm", "refused"))


# -----------------------------------------------------------------------------
# Access phases without a setup phase
# -----------------------------------------------------------------------------
# The datasheet has such an access phase ignored. These run apart from the
# rest, because the unit's APB protocol assumption reports them as a failure.
@cocotb.test(timeout_time=LONG_TIMEOUT, timeout_unit="us")
async def test_lone_access_phases(dut):
    """Access phases that follow no setup phase have no effect."""
    bench = Bench(dut, "lone_access_phases")
    await bench.start()
    first = random_report(bench.rng, "rd_err_req_i", DECODE)

    # From idle
    await bench.lone_access(IRQ_ENABLE, True, STATUS_BITS)
    await bench.expect(IRQ_ENABLE, 0, "write as a lone access phase")
    await bench.report({"rd_err_req_i": first})
    await bench.lone_access(ERR_STATUS, True, STATUS_BITS)
    await bench.expect(ERR_STATUS, 1, "W1C as a lone access phase")

    # A further access cycle after a completed transfer
    await bench.write(IRQ_ENABLE, 0x1)
    await bench.raw_transfer(ERR_STATUS, True, STATUS_BITS, extra_access=1,
                             access_reports={"rd_err_req_i": first})
    await bench.expect(ERR_STATUS, 1, "report in the access cycle, access held one more cycle")
    await bench.raw_transfer(IRQ_ENABLE, True, 0x6, extra_access=2)
    await bench.expect(IRQ_ENABLE, 0x6, "write with a held access phase")
    await bench.write(ERR_STATUS, STATUS_BITS)
    await bench.write(IRQ_ENABLE, 0)

    await random_streams(bench, "lone_random", lone=True)
    await bench.finish()

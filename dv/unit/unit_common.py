# =============================================================================
# unit_common.py : shared helpers of the unit testbenches
# =============================================================================

import os
import random

from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

CLOCK_NS = 4

# Field widths of the package
COORD_W = 8
HEADER_W = 29
PORT_W = 3
VC_W = 2
AGE_W = 4
CREDIT_W = 4
TEMP_W = 10
STATE_W = 25
NUM_PORTS = 7
NUM_DIRS = 6
NUM_EPOCHS = 2
AGE_MAX = (1 << AGE_W) - 1
CREDITS_FULL = 5

# Mesh of the product, for the routing function sweeps
MESH = (8, 8, 4)
MZ = 4


# -----------------------------------------------------------------------------
# Run settings from the makefile
# -----------------------------------------------------------------------------
def run_params():
    """Top parameters of the run, from UNIT_PARAMS (NAME=VALUE ...)."""
    params = {}
    for item in os.environ.get("UNIT_PARAMS", "").split():
        name, value = item.split("=")
        params[name] = int(value)
    return params


def run_seed():
    return int(os.environ.get("UNIT_SEED", "1"))


def make_rng(test_name):
    """One generator per test, so a test's stimulus doesn't depend on the others."""
    return random.Random("%d:%s" % (run_seed(), test_name))


# -----------------------------------------------------------------------------
# Packing of flat vectors
# -----------------------------------------------------------------------------
def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (index * width)
    return word


def unpack(word, width, count):
    mask = (1 << width) - 1
    return [(word >> (index * width)) & mask for index in range(count)]


def pack_coord(coord):
    return (coord[2] << 6) | (coord[1] << 3) | coord[0]


def unpack_coord(value):
    return (value & 0x7, (value >> 3) & 0x7, (value >> 6) & 0x3)


def pack_header(dst, src, msg_class, mode, lth, epoch, route_mask):
    return (
        (pack_coord(dst) << 21)
        | (pack_coord(src) << 13)
        | (msg_class << 12)
        | (mode << 11)
        | (lth << 8)
        | (epoch << 7)
        | route_mask
    )


def read_int(handle):
    """Integer value of a signal, failing on X or Z."""
    value = handle.value
    if not value.is_resolvable:
        raise AssertionError("%s is not resolvable: %s" % (handle._name, value))
    return int(value)


# -----------------------------------------------------------------------------
# Clock and reset
# -----------------------------------------------------------------------------
async def start_clock_and_reset(dut, cycles=4):
    # Reset is low before the first clock edge, so that no assertion samples
    # the random start state outside reset
    dut.rst_ni.value = 0
    await Timer(1, unit="ns")
    Clock(dut.clk_i, CLOCK_NS, unit="ns").start()
    await ClockCycles(dut.clk_i, cycles)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await RisingEdge(dut.clk_i)


async def after_edge():
    """A point after the rising edge, where inputs of the cycle are driven."""
    await Timer(1, unit="ns")


async def settle():
    """A point late in the cycle, where combinational outputs are read."""
    await Timer(CLOCK_NS - 2, unit="ns")


class Mismatches:
    """Collects failing cases and reports the first few."""

    def __init__(self, log, title, limit=20):
        self.log = log
        self.title = title
        self.limit = limit
        self.count = 0
        self.checks = 0

    def check(self, ok, text):
        self.checks += 1
        if not ok:
            self.count += 1
            if self.count <= self.limit:
                self.log.error("%s: %s", self.title, text)

    def finish(self):
        self.log.info("%s: %d checks, %d mismatches", self.title, self.checks, self.count)
        assert self.checks > 0, "%s: nothing was checked" % self.title
        assert self.count == 0, "%s: %d of %d checks failed" % (self.title, self.count, self.checks)

# =============================================================================
# test_reg_header.py : C register header against the testbench's map
# =============================================================================

import re
import subprocess
from pathlib import Path

import pytest

import top_ni

ROOT = Path(__file__).resolve().parents[2]
HEADER = ROOT / "include" / "sw_regs.h"

# Register offsets of the testbench, by header name
OFFSETS = {
    "SW_REG_ID": top_ni.REG_ID,
    "SW_REG_NODE": top_ni.REG_NODE,
    "SW_REG_STATE": top_ni.REG_STATE,
    "SW_REG_IRQ_STATUS": top_ni.REG_IRQ_STATUS,
    "SW_REG_IRQ_ENABLE": top_ni.REG_IRQ_ENABLE,
    "SW_REG_ERR_RUNT": top_ni.REG_ERR_RUNT,
    "SW_REG_ERR_LONG": top_ni.REG_ERR_LONG,
    "SW_REG_ERR_DEST": top_ni.REG_ERR_DEST,
    "SW_REG_THRESH": top_ni.REG_THRESH,
    "SW_REG_SAMPLE_PERIOD": top_ni.REG_SAMPLE_PERIOD,
    "SW_REG_THROTTLE_FLOOR": top_ni.REG_THROTTLE_FLOOR,
    "SW_REG_CTRL": top_ni.REG_CTRL,
    "SW_REG_CTRL_STATUS": top_ni.REG_CTRL_STATUS,
    "SW_REG_STATE_CHANGES": top_ni.REG_STATE_CHANGES,
    "SW_REG_DRAIN_CYCLES": top_ni.REG_DRAIN_CYCLES,
    "SW_REG_TEMP_MAX": top_ni.REG_TEMP_MAX,
}

# Values the testbench and the interface datasheet use for fields and resets
VALUES = {
    "SW_ID_RESET": top_ni.ID_VALUE,
    "SW_IRQ_RUNT_MASK": top_ni.IRQ_RUNT,
    "SW_IRQ_LONG_MASK": top_ni.IRQ_LONG,
    "SW_IRQ_DEST_MASK": top_ni.IRQ_DEST,
    "SW_IRQ_THROTTLE_MASK": 1 << 3,
    "SW_IRQ_DRAIN_STALL_MASK": 1 << 4,
    "SW_THRESH_RESET": 0x3FF,
    "SW_SAMPLE_PERIOD_RESET": 1024,
    "SW_THROTTLE_FLOOR_RESET": 64,
    "SW_CTRL_RESET": 1,
    "SW_NODE_X_MASK": 0x7,
    "SW_NODE_Y_MASK": 0x7 << 3,
    "SW_NODE_Z_MASK": 0x3 << 6,
    "SW_NODE_ROOT_MASK": 1 << 10,
    "SW_STATE_EPOCH_MASK": 1 << 4,
    "SW_STATE_DRAINED_MASK": 1 << 5,
    "SW_STATE_TEMP_MASK": 0x3FF << 16,
}


@pytest.fixture(scope="module")
def header_values(tmp_path_factory):
    """Every object-like macro of the header, evaluated by the C compiler."""
    names = re.findall(r"^#define\s+(SW_\w+)\s+\S", HEADER.read_text(), re.MULTILINE)
    names = [name for name in names if name != "SW_REGS_H"]
    folder = tmp_path_factory.mktemp("header")
    program = folder / "values.c"
    lines = ['#include <stdio.h>', '#include "sw_regs.h"', "int main(void) {"]
    for name in names:
        lines.append('  printf("%%s %%lu\\n", "%s", (unsigned long)(%s));' % (name, name))
    lines += ["  return 0;", "}"]
    program.write_text("\n".join(lines) + "\n")
    binary = folder / "values"
    subprocess.run(["gcc", "-std=c99", "-Wall", "-Werror", "-I", str(HEADER.parent),
                    "-o", str(binary), str(program)], check=True)
    output = subprocess.run([str(binary)], check=True, capture_output=True, text=True).stdout
    return {name: int(value) for name, value in (line.split() for line in output.splitlines())}


def test_offsets_match(header_values):
    for name, offset in OFFSETS.items():
        assert header_values.get(name) == offset, name


def test_fields_and_resets_match(header_values):
    for name, value in VALUES.items():
        assert header_values.get(name) == value, name


def test_every_register_has_an_offset(header_values):
    offsets = {value for name, value in header_values.items()
               if re.fullmatch(r"SW_REG_[A-Z_]+", name) and not name.endswith(("_FIRST", "_LAST"))}
    assert offsets == set(OFFSETS.values())

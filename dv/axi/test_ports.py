# =============================================================================
# test_ports.py : top port list against the datasheet's ports and properties
# =============================================================================

import os
import re

import pytest

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TOP = os.path.join(ROOT, "rtl", "sw_axi_ni.sv")
DATASHEET = os.path.join(ROOT, "doc", "axi_ni.rst")

WIDTHS = {"AXI_ID_W": 8, "AXI_ADDR_W": 48, "AXI_DATA_W": 256, "AXI_STRB_W": 32, "AXI_LEN_W": 8,
          "AXI_SIZE_W": 3, "CPL_ID_W": 4, "COORD_W": 8}

INPUT_CHANNELS = ("aw", "w", "ar")


def port_list():
    """Ports of the top: name -> (direction, width). Reads the header only."""
    with open(TOP) as handle:
        text = handle.read()
    header = text[text.index("module sw_axi_ni"):]
    header = header[:header.index(");")]
    ports = {}
    pattern = re.compile(r"\b(input|output)\s+logic\s*((?:\[[^\]]*\]\s*)*)(\w+)")
    for direction, ranges, name in pattern.findall(header):
        width = 1
        for high, low in re.findall(r"\[\s*([^:\]]+?)\s*:\s*([^\]]+?)\s*\]", ranges):
            expr = high
            for key, value in WIDTHS.items():
                expr = re.sub(r"\b%s\b" % key, str(value), expr)
            try:
                width *= eval(expr, {"__builtins__": {}}) - int(low) + 1
            except (NameError, SyntaxError, ValueError):
                width = None
                break
        ports[name] = (direction, width)
    return ports


def datasheet_section(title):
    with open(DATASHEET) as handle:
        text = handle.read()
    start = text.index(title)
    return text[start:start + 4000]


def subordinate_signals():
    """(channel, signal, width) from the datasheet's subordinate port table."""
    section = datasheet_section(".. table:: Subordinate port")
    lines = section.splitlines()
    rules = [k for k, line in enumerate(lines) if re.match(r"\s+=+\s+=+\s*$", line)]
    signals = []
    channel = None
    for line in lines[rules[1] + 1:rules[2]]:
        line = line[3:]
        if not line.strip():
            continue
        head = line[:9].strip()
        if head:
            channel = head.lower()
        for item in line[9:].split(","):
            item = item.strip()
            if not item:
                continue
            match = re.match(r"(\w+)(?:\s*\((\d+)\))?", item)
            signals.append((channel, match.group(1), int(match.group(2) or 1)))
    return signals


def properties():
    section = datasheet_section(".. table:: AXI5 properties")
    found = {}
    for line in section.splitlines():
        match = re.match(r"\s+(\w+)\s+(True|False|\d+)\b", line)
        if match:
            found[match.group(1)] = match.group(2)
    return found


def subordinate_direction(channel, signal):
    forward = channel in INPUT_CHANNELS
    if signal.endswith("ready"):
        forward = not forward
    return "input" if forward else "output"


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
def test_datasheet_tables_parse():
    assert len(subordinate_signals()) == 49
    assert properties().get("Atomic_Transactions") == "False"


@pytest.mark.parametrize("port", ["s_axi", "m_axi"])
def test_every_datasheet_signal_is_a_port(port):
    ports = port_list()
    problems = []
    for channel, signal, width in subordinate_signals():
        direction = subordinate_direction(channel, signal)
        if port == "m_axi":
            direction = "output" if direction == "input" else "input"
            if signal in ("awid", "bid", "arid", "rid"):
                width = 4
        suffix = "_i" if direction == "input" else "_o"
        name = "%s_%s%s" % (port, signal, suffix)
        if name not in ports:
            problems.append("%s missing" % name)
        elif ports[name][1] != width:
            problems.append("%s is %s bits, datasheet %d" % (name, ports[name][1], width))
    assert not problems, problems


def test_atomic_transactions_false_means_no_awatop():
    assert properties()["Atomic_Transactions"] == "False"
    assert not [name for name in port_list() if "atop" in name]


def test_declared_signal_groups():
    ports = port_list()
    props = properties()
    if props["Wakeup_Signals"] == "True":
        assert "s_axi_awakeup_i" in ports and "m_axi_awakeup_o" in ports
    if props["Unique_ID_Support"] == "True":
        for port, into, out in (("s_axi", "_i", "_o"), ("m_axi", "_o", "_i")):
            for name in ("awidunq" + into, "aridunq" + into, "bidunq" + out, "ridunq" + out):
                assert "%s_%s" % (port, name) in ports
    if props["Trace_Signals"] == "True":
        for port in ("s_axi", "m_axi"):
            assert len([n for n in ports if n.startswith(port) and "trace" in n]) == 5
    if props["Poison"] == "False":
        assert not [n for n in ports if "poison" in n]
    if props["Loopback_Signals"] == "False":
        assert not [n for n in ports if "loop" in n]


def test_no_ports_beyond_the_datasheet():
    ports = port_list()
    listed = {signal for _, signal, _ in subordinate_signals()}
    extra = [name for name in ports if name.startswith(("s_axi_", "m_axi_"))
             and re.sub(r"^[sm]_axi_|_[io]$", "", name) not in listed]
    assert not extra, extra

"""Reset from X on the gate-level netlist, with every input idle."""

import json
import os
import re
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

CLOCK_PS = 1666

# Outputs that must be 0 or 1 in every cycle after reset
CONTROL = (
    "o_pready", "o_pslverr", "o_rx_ready", "o_db_ready", "o_cpl_ready", "o_dbr_valid",
    "o_gnt_valid", "o_cnp_valid", "o_axi_awvalid", "o_axi_wvalid", "o_axi_bready",
    "o_axi_arvalid", "o_axi_rready", "o_irq",
)

# Outputs behind the reset gate, low from the edge that samples i_rst_n low
GATED = (
    "o_pready", "o_irq", "o_rx_ready", "o_db_ready", "o_cpl_ready", "o_gnt_valid", "o_cnp_valid",
    "o_dbr_valid", "o_axi_awvalid", "o_axi_wvalid", "o_axi_arvalid", "o_axi_bready", "o_axi_rready",
)

# With the inputs idle and CTRL.ENABLE at its reset value nothing is offered or taken at any port
IDLE_LOW = tuple(name for name in GATED if name not in ("o_axi_bready", "o_axi_rready"))

# Payload outputs by the valid that qualifies them
QUALIFIER = (
    (re.compile(r"o_prdata$"), "o_pready"),
    (re.compile(r"o_dbr_\w+$"), "o_dbr_valid"),
    (re.compile(r"o_gnt_\w+$"), "o_gnt_valid"),
    (re.compile(r"o_cnp_\w+$"), "o_cnp_valid"),
    (re.compile(r"o_axi_aw\w+$"), "o_axi_awvalid"),
    (re.compile(r"o_axi_w\w+$"), "o_axi_wvalid"),
    (re.compile(r"o_axi_ar\w+$"), "o_axi_arvalid"),
)

# Inputs that are readies of the block's output streams, held high so that any offer is taken
SINK_READIES = ("i_gnt_ready", "i_cnp_ready", "i_dbr_ready", "i_axi_awready", "i_axi_wready", "i_axi_arready")


def netlist_ports(path):
    """Inputs and outputs of gv_top as the netlist declares them."""
    text = Path(path).read_text()
    start = re.search(r"^module gv_top\s*\(", text, re.MULTILINE)
    if start is None:
        raise AssertionError(f"{path} has no module gv_top")
    end = text.find("\nendmodule", start.end())
    body = text[start.end():end]
    inputs = re.findall(r"^\s*input\s+(?:\[[^\]]*\]\s*)?(\w+)\s*;", body, re.MULTILINE)
    outputs = re.findall(r"^\s*output\s+(?:\[[^\]]*\]\s*)?(\w+)\s*;", body, re.MULTILINE)
    return inputs, outputs


def classify(outputs):
    """Control outputs and payload outputs with their valid; fails on an output of neither kind."""
    control = [name for name in outputs if name in CONTROL]
    missing = sorted(set(CONTROL) - set(control))
    if missing:
        raise AssertionError(f"control outputs missing from the netlist: {missing}")
    payload = {}
    unknown = []
    for name in outputs:
        if name in CONTROL:
            continue
        qualifier = next((valid for pattern, valid in QUALIFIER if pattern.match(name)), None)
        if qualifier is None:
            unknown.append(name)
        else:
            payload[name] = qualifier
    if unknown:
        raise AssertionError(f"outputs that are neither control nor qualified payload: {unknown}")
    return control, payload


def known(handle):
    return handle.value.is_resolvable


@cocotb.test()
async def reset_from_x(dut):
    """Reset for the specified number of cycles from an unknown state, then idle for some cycles."""
    reset_cycles = int(os.environ.get("GATES_RESET_CYCLES", "1"))
    idle_cycles = int(os.environ.get("GATES_IDLE_CYCLES", "1000"))
    inputs, outputs = netlist_ports(os.environ["GATES_NETLIST"])
    control, payload = classify(outputs)
    handles = {name: getattr(dut, name) for name in outputs}
    failures = []

    def fail(message):
        if len(failures) < 50:
            dut._log.error(message)
        failures.append(message)

    # Idle inputs and reset low before the first edge
    for name in inputs:
        getattr(dut, name).value = 0
    for name in SINK_READIES:
        getattr(dut, name).value = 1
    await Timer(CLOCK_PS // 2, unit="ps")

    # Flops and macro words start unknown, so the registered outputs do too
    unknown_at_start = [name for name in control if not known(handles[name])]
    dut._log.info(f"before the first edge, unknown control outputs: {unknown_at_start}")
    if not unknown_at_start:
        fail("every control output is known before the first clock edge, so the state did not start as X")

    # No reset at all is allowed here only to show that the check then fails
    if reset_cycles == 0:
        dut.i_rst_n.value = 1
    cocotb.start_soon(Clock(dut.i_clk, CLOCK_PS, unit="ps").start(start_high=False))

    # Edges that sample i_rst_n low, then edges 0 and 1 while the units load their reset values
    for edge in range(-reset_cycles, 2):
        await RisingEdge(dut.i_clk)
        if edge == -1:
            dut.i_rst_n.value = 1
        await ReadOnly()
        for name in GATED:
            if str(handles[name].value) != "0":
                fail(f"edge {edge}: {name} is {handles[name].value} during reset, expected 0")

    # From edge 2 the block is out of reset
    counts = {name: 0 for name in control}
    for cycle in range(idle_cycles):
        await RisingEdge(dut.i_clk)
        await ReadOnly()
        for name in control:
            value = handles[name].value
            if not value.is_resolvable:
                fail(f"cycle {cycle}: {name} is {value}, expected 0 or 1")
                continue
            counts[name] += int(value)
            if name in IDLE_LOW and int(value):
                fail(f"cycle {cycle}: {name} is 1 with every input idle, expected 0")
        for name, valid in payload.items():
            if str(handles[valid].value) == "1" and not known(handles[name]):
                fail(f"cycle {cycle}: {name} is {handles[name].value} while {valid} is high")

    summary = {
        "reset_cycles": reset_cycles,
        "idle_cycles": idle_cycles,
        "control_outputs": control,
        "payload_outputs": len(payload),
        "unknown_before_first_edge": unknown_at_start,
        "cycles_high": counts,
        "failures": len(failures),
        "first_failures": failures[:20],
    }
    Path(os.environ.get("GATES_SUMMARY", "reset_summary.json")).write_text(json.dumps(summary, indent=1))
    dut._log.info(f"{len(control)} control and {len(payload)} payload outputs checked in {idle_cycles} cycles "
                  f"after a reset of {reset_cycles} cycles: {len(failures)} failures")
    assert not failures, f"{len(failures)} failures, the first: {failures[0]}"

#!/usr/bin/env python3
"""Testbench for the reset check of unit netlists behind their RTL ports."""

import argparse
import os
import re
import sys

CLOCK = "clk_i"
RESET = "rst_ni"

# Outputs sampled after reset
SAMPLED = {
    "pgh_ldpc": (
        "table_fault_o", "init_done_o", "input_free_o", "load_ready_o", "unload_valid_o",
        "unload_first_o", "unload_last_o", "unload_error_o", "result_valid_o", "usage_valid_o",
        "busy_o", "busy_partition_o", "idle_o", "ram_event_o", "tmr_mismatch_o"),
    "pgh_rst_sync": ("rst_no", "mismatch_o"),
    "pgh_apb_split": ("pready_o", "pslverr_o", "psel_o", "tmr_mismatch_o"),
    "pgh_regs": (
        "apb_pready_o", "apb_pslverr_o", "axi_arvalid_o", "axi_rready_o", "config_o",
        "admit_enable_o", "descriptor_valid_o", "completion_ring_o", "completion_resume_o",
        "table_write_o", "table_loaded_o", "scrub_enable_o", "chan_timeout_o", "ram_event_o",
        "tmr_mismatch_o", "quiesce_o", "apply_check_o", "irq_o"),
    "pgh_ladder": (
        "descriptor_ready_o", "patrol_ready_o", "patrol_request_o", "patrol_cost_o",
        "patrol_take_valid_o", "patrol_refund_valid_o", "patrol_result_valid_o", "claim_valid_o",
        "cancel_valid_o", "release_valid_o", "command_valid_o", "read_done_ready_o",
        "decode_ready_o", "bch_ready_o", "ready_valid_o", "open_valid_o", "finish_valid_o",
        "refresh_valid_o", "in_flight_o", "idle_o", "active_o", "ram_event_o", "tmr_mismatch_o"),
    "pgh_chan": (
        "command_ready_o", "chan_req_valid_o", "chan_data_ready_o", "bind_valid_o",
        "write_valid_o", "write_o", "done_valid_o", "done_o", "idle_o", "fault_count_o",
        "ram_event_o", "tmr_mismatch_o"),
    "pgh_llr": (
        "can_claim_o", "can_bind_o", "bind_buffer_o", "load_ready_o", "engine_load_valid_o",
        "engine_load_first_o", "engine_load_last_o", "engine_load_error_o", "claimed_o", "held_o",
        "free_count_o", "ram_event_o", "tmr_mismatch_o"),
    "pgh_match": (
        "ready_ready_o", "load_valid_o", "engine_cycles_o", "rank_o", "decision_o",
        "tmr_mismatch_o"),
    "pgh_bch_arb": (
        "engine_ready_o", "bch_valid_o", "bch_first_o", "bch_last_o", "bch_error_o",
        "tmr_mismatch_o"),
    "pgh_bch": (
        "in_ready_o", "sector_valid_o", "sector_last_o", "result_valid_o", "ram_event_o",
        "tmr_mismatch_o"),
    "pgh_cpl": (
        "open_ready_o", "finish_ready_o", "sector_ready_o", "axi_awvalid_o", "axi_wvalid_o",
        "axi_wstrb_o", "axi_wlast_o", "axi_bready_o", "retire_valid_o", "completion_producer_o",
        "completion_written_o", "completion_error_o", "idle_o", "ram_event_o", "tmr_mismatch_o"),
    "pgh_scrub": (
        "apb_pready_o", "apb_pslverr_o", "patrol_valid_o", "patrol_grant_o", "refresh_ready_o",
        "scrub_step_o", "irq_o", "tmr_mismatch_o"),
    "pgh_safe": ("apb_pready_o", "apb_pslverr_o", "irq_o"),
    "pgh_top": (
        "apb_pready_o", "apb_pslverr_o", "axi_awvalid_o", "axi_wvalid_o", "axi_wstrb_o",
        "axi_wlast_o", "axi_bready_o", "axi_arvalid_o", "axi_rready_o", "chan_req_valid_o",
        "chan_data_ready_o", "irq_o"),
}

# Data outputs left out, each read only while the named qualifier is high
AR_FIELD = "read address field, read only with axi_arvalid_o"
AW_FIELD = "write address field, read only with axi_awvalid_o"
EXCLUDED = {
    ("pgh_ldpc", "unload_header_o"): "header of the unload stream, read only with unload_valid_o",
    ("pgh_ldpc", "unload_data_o"): "hard-decision data, read only with unload_valid_o",
    ("pgh_ldpc", "result_o"): "decode result record, read only with result_valid_o",
    ("pgh_ldpc", "usage_o"): "engine usage record, read only with usage_valid_o",
    ("pgh_apb_split", "prdata_o"): "APB read data, read only with pready_o",
    ("pgh_regs", "apb_prdata_o"): "APB read data, read only with apb_pready_o",
    ("pgh_regs", "axi_arid_o"): AR_FIELD,
    ("pgh_regs", "axi_araddr_o"): AR_FIELD,
    ("pgh_regs", "axi_arlen_o"): AR_FIELD,
    ("pgh_regs", "axi_arsize_o"): AR_FIELD,
    ("pgh_regs", "axi_arburst_o"): AR_FIELD,
    ("pgh_regs", "descriptor_o"): "descriptor record, read only with descriptor_valid_o",
    ("pgh_regs", "table_address_o"): "code table word address, read only with table_write_o",
    ("pgh_regs", "table_data_o"): "code table word, read only with table_write_o",
    ("pgh_ladder", "patrol_take_partition_o"):
        "partition of a take, read only with patrol_take_valid_o",
    ("pgh_ladder", "patrol_refund_partition_o"):
        "partition of a refund, read only with patrol_refund_valid_o",
    ("pgh_ladder", "patrol_refund_cost_o"):
        "cost of a refund, read only with patrol_refund_valid_o",
    ("pgh_ladder", "patrol_result_o"): "patrol result record, read only with patrol_result_valid_o",
    ("pgh_ladder", "claim_partition_o"): "partition of a claim, read only with claim_valid_o",
    ("pgh_ladder", "cancel_partition_o"): "partition of a cancel, read only with cancel_valid_o",
    ("pgh_ladder", "release_buffer_o"): "buffer of a release, read only with release_valid_o",
    ("pgh_ladder", "command_o"): "read command record, read only with command_valid_o",
    ("pgh_ladder", "ready_o"): "read verdict record, read only with ready_valid_o",
    ("pgh_ladder", "open_o"): "slot open record, read only with open_valid_o",
    ("pgh_ladder", "finish_o"): "slot finish record, read only with finish_valid_o",
    ("pgh_ladder", "refresh_o"): "refresh request record, read only with refresh_valid_o",
    ("pgh_chan", "chan_req_o"): "NAND request record, read only with chan_req_valid_o",
    ("pgh_chan", "bind_partition_o"): "partition of a bind, read only with bind_valid_o",
    ("pgh_llr", "engine_load_job_o"): "decode job record, read only with engine_load_valid_o",
    ("pgh_llr", "engine_load_llr_o"): "LLR data, read only with engine_load_valid_o",
    ("pgh_match", "load_o"): "load command record, read only with load_valid_o",
    ("pgh_bch_arb", "bch_header_o"): "header of the decoder stream, read only with bch_valid_o",
    ("pgh_bch_arb", "bch_data_o"): "codeword data, read only with bch_valid_o",
    ("pgh_bch", "sector_context_o"): "context of a sector beat, read only with sector_valid_o",
    ("pgh_bch", "sector_data_o"): "sector data, read only with sector_valid_o",
    ("pgh_bch", "result_o"): "BCH result record, read only with result_valid_o",
    ("pgh_cpl", "axi_awid_o"): AW_FIELD,
    ("pgh_cpl", "axi_awaddr_o"): AW_FIELD,
    ("pgh_cpl", "axi_awlen_o"): AW_FIELD,
    ("pgh_cpl", "axi_awsize_o"): AW_FIELD,
    ("pgh_cpl", "axi_awburst_o"): AW_FIELD,
    ("pgh_cpl", "axi_wdata_o"): "write data, read only with axi_wvalid_o",
    ("pgh_cpl", "retire_context_o"): "retired context, read only with retire_valid_o",
    ("pgh_scrub", "apb_prdata_o"): "APB read data, read only with apb_pready_o",
    ("pgh_scrub", "patrol_channel_o"): "channel of a patrol read, read only with patrol_valid_o",
    ("pgh_scrub", "patrol_address_o"): "address of a patrol read, read only with patrol_valid_o",
    ("pgh_safe", "apb_prdata_o"): "APB read data, read only with apb_pready_o",
    ("pgh_top", "apb_prdata_o"): "APB read data, read only with apb_pready_o",
    ("pgh_top", "axi_awid_o"): AW_FIELD,
    ("pgh_top", "axi_awaddr_o"): AW_FIELD,
    ("pgh_top", "axi_awlen_o"): AW_FIELD,
    ("pgh_top", "axi_awsize_o"): AW_FIELD,
    ("pgh_top", "axi_awburst_o"): AW_FIELD,
    ("pgh_top", "axi_wdata_o"): "write data, read only with axi_wvalid_o",
    ("pgh_top", "axi_arid_o"): AR_FIELD,
    ("pgh_top", "axi_araddr_o"): AR_FIELD,
    ("pgh_top", "axi_arlen_o"): AR_FIELD,
    ("pgh_top", "axi_arsize_o"): AR_FIELD,
    ("pgh_top", "axi_arburst_o"): AR_FIELD,
    ("pgh_top", "chan_req_o"): "NAND request record, read only with chan_req_valid_o",
}


def read_modules(paths):
    # Collect the ports of every module in the netlists, and the names in each header
    modules = {}
    headers = {}
    header = re.compile(r"^module (\S+)\s*\((.*)")
    port = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\S+);")
    for path in paths:
        name = None
        listing = None
        if not os.path.isfile(path):
            sys.exit(f"gate_reset: no netlist {path}")
        with open(path) as handle:
            for line in handle:
                match = header.match(line)
                if match:
                    name = match.group(1).lstrip("\\")
                    modules[name] = []
                    listing = match.group(2)
                    if ");" in listing:
                        headers[name] = listing
                        listing = None
                    continue
                if name is None:
                    continue
                if listing is not None:
                    listing += line
                    if ");" in line:
                        headers[name] = listing
                        listing = None
                    continue
                if line.startswith("endmodule"):
                    name = None
                    continue
                match = port.match(line)
                if match:
                    width = 1
                    if match.group(2) is not None:
                        width = abs(int(match.group(2)) - int(match.group(3))) + 1
                    modules[name].append((match.group(1), match.group(4).lstrip("\\"), width))
    for name, listing in headers.items():
        listed = {text.strip().lstrip("\\") for text in listing.split(");")[0].split(",")}
        declared = {port_name for _, port_name, _ in modules[name]}
        headers[name] = sorted(listed - declared - {""})
    return modules, headers


def find_module(modules, unit):
    # Take the module of the unit itself or its first kept instance
    if unit in modules:
        return unit
    for name in sorted(modules):
        if name.startswith(unit + "$"):
            return name
    sys.exit(f"gate_reset: no module for {unit} in the netlists")


def classify(unit, module, ports, unread):
    # Sort every output into sampled or excluded, and fail on any other
    if unit not in SAMPLED:
        sys.exit(f"gate_reset: {unit} has no list of sampled outputs")
    if not ports:
        sys.exit(f"gate_reset: no ports found for {module}")
    if unread:
        sys.exit(f"gate_reset: {module} has ports without a declaration read here: "
                 f"{' '.join(unread)}")
    names = [name for _, name, _ in ports]
    if CLOCK not in names or RESET not in names:
        sys.exit(f"gate_reset: {module} has no {CLOCK} or {RESET}")
    outputs = {name: width for direction, name, width in ports if direction != "input"}
    if not outputs:
        sys.exit(f"gate_reset: {module} has no outputs")
    sampled = set(SAMPLED[unit])
    excluded = {port for listed, port in EXCLUDED if listed == unit}
    errors = []
    for name in sorted(sampled & excluded):
        errors.append(f"{unit}.{name} is both sampled and excluded")
    for name in outputs:
        if name not in sampled and name not in excluded:
            errors.append(f"{unit}.{name} is neither sampled nor excluded")
    for name in sorted((sampled | excluded) - set(outputs)):
        errors.append(f"{unit}.{name} is listed but is not an output of {module}")
    if errors:
        sys.exit("\n".join(f"gate_reset: {error}" for error in errors))
    return ([name for name in outputs if name in sampled],
            [name for name in outputs if name in excluded])


def write_testbench(modules, headers, units, reset_cycles, check_cycles, period_ns):
    lines = ["`timescale 1ns/1ps", "", "module tb_gate_reset;", "",
             "  reg clk = 1'b0;", "  reg rst_n = 1'b0;", "  integer cycle;",
             "  integer failures = 0;", "  integer checked = 0;", "",
             f"  always #{period_ns / 2.0} clk = ~clk;", ""]
    checks = []
    summary = []
    for index, unit in enumerate(units):
        module = find_module(modules, unit)
        ports = modules[module]
        sampled, excluded = classify(unit, module, ports, headers.get(module, []))
        connections = []
        lines.append(f"  // {unit}")
        for direction, name, width in ports:
            if name == CLOCK:
                connections.append(f".{name}(clk)")
            elif name == RESET:
                connections.append(f".{name}(rst_n)")
            elif direction == "input":
                connections.append(f".{name}({{{width}{{1'b0}}}})")
            else:
                wire = f"unit{index}_{name}"
                lines.append(f"  wire [{width - 1}:0] {wire};")
                connections.append(f".{name}({wire})")
                if name in sampled:
                    checks.append((unit, name, wire, width))
        bits = sum(check[3] for check in checks if check[0] == unit)
        summary.append(f"{unit} {len(sampled)} outputs ({bits} bits) sampled, "
                       f"{len(excluded)} excluded")
        lines.append(f"  \\{module} unit{index} (")
        lines.append(",\n".join("    " + text for text in connections))
        lines.append("  );")
        lines.append("")

    # Count the unknown cycles of each output
    for number, (unit, name, wire, width) in enumerate(checks):
        lines.append(f"  integer unknown{number} = 0;")
    lines.append("")

    # Hold reset, then look at every sampled output in the middle of each cycle
    lines += ["  initial begin",
              f"    $display(\"gate_reset: {len(units)} netlists, {len(checks)} sampled outputs, "
              f"{sum(check[3] for check in checks)} bits\");"]
    lines += [f"    $display(\"gate_reset: {text}\");" for text in summary]
    lines += [f"    repeat ({reset_cycles}) @(posedge clk);",
              "    @(negedge clk) rst_n = 1'b1;",
              f"    for (cycle = 1; cycle <= {check_cycles}; cycle = cycle + 1) begin",
              "      @(negedge clk);"]
    for number, (unit, name, wire, width) in enumerate(checks):
        value = "%b" if width <= 64 else "%h"
        lines += ["      checked = checked + 1;",
                  f"      if (^{wire} === 1'bx) begin",
                  "        failures = failures + 1;",
                  f"        unknown{number} = unknown{number} + 1;",
                  f"        if (unknown{number} == 1) $display(\"FAIL {unit}.{name} = {value} in cycle %0d "
                  f"after reset\", {wire}, cycle);",
                  "      end"]
    lines += ["      if (cycle % 25 == 0) $display(\"gate_reset: cycle %0d, %0d unknown\", cycle, failures);",
              "    end"]

    # Name every output that was unknown
    for number, (unit, name, wire, width) in enumerate(checks):
        lines.append(f"    if (unknown{number} != 0) $display(\"FAIL {unit}.{name} unknown in %0d of "
                     f"{check_cycles} cycles\", unknown{number});")
    lines += ["    $display(\"%0d passed, %0d failed\", checked - failures, failures);",
              "    $finish;", "  end", "", "endmodule", ""]
    return "\n".join(lines), summary


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--output", required=True)
    parser.add_argument("--units", required=True, help="unit names, blank separated")
    parser.add_argument("--reset-cycles", type=int, default=8)
    parser.add_argument("--check-cycles", type=int, default=100)
    parser.add_argument("--period-ns", type=float, default=15.625)
    parser.add_argument("netlists", nargs="+")
    args = parser.parse_args()
    units = args.units.split()
    if not units:
        sys.exit("gate_reset: no units")
    modules, headers = read_modules(args.netlists)
    text, summary = write_testbench(modules, headers, units, args.reset_cycles,
                                    args.check_cycles, args.period_ns)
    with open(args.output, "w") as handle:
        handle.write(text)
    for line in summary:
        print(f"gate_reset: {line}")
    print(f"gate_reset: wrote {args.output}")


if __name__ == "__main__":
    main()

"""Stuck-at fault simulation of one slice's duplicated pipeline on a recorded port trace."""

import argparse
import math
import os
import pickle
import re
import sys
import time

import numpy as np
from kyupy import logic_sim, verilog
from kyupy.logic_sim import c_prop_2v_cpu

# Port order of the probe's two concatenations, most significant first
TRACE_INPUTS = [
    'rst_n', 's_req_valid', 's_req_flit', 's_rsp_valid', 's_rsp_flit', 's_dat_valid', 's_dat_flit',
    'm_snp_crd', 'm_rsp_crd', 'm_dat_crd', 'm_axi_arready', 'm_axi_awready', 'm_axi_wready',
    'm_axi_rvalid', 'm_axi_rid', 'm_axi_rdata', 'm_axi_rresp', 'm_axi_rlast', 'm_axi_bvalid',
    'm_axi_bid', 'm_axi_bresp', 's_apb_psel', 's_apb_penable', 's_apb_pwrite', 's_apb_paddr',
    's_apb_pwdata', 's_apb_pstrb']
TRACE_OUTPUTS = [
    's_req_crd', 's_rsp_crd', 's_dat_crd', 'm_snp_valid', 'm_snp_flit', 'm_rsp_valid', 'm_rsp_flit',
    'm_dat_valid', 'm_dat_flit', 'm_axi_arvalid', 'm_axi_arid', 'm_axi_araddr', 'm_axi_arlen',
    'm_axi_arsize', 'm_axi_arburst', 'm_axi_awvalid', 'm_axi_awid', 'm_axi_awaddr', 'm_axi_awlen',
    'm_axi_awsize', 'm_axi_awburst', 'm_axi_wvalid', 'm_axi_wdata', 'm_axi_wstrb', 'm_axi_wlast',
    'm_axi_rready', 'm_axi_bready', 's_apb_prdata', 's_apb_pready', 's_apb_pslverr', 'fault', 'irq']

RAM_W = 768


def bit_name(name):
    match = re.fullmatch(r'(.*)\[(\d+)\]', name)
    return (match.group(1), int(match.group(2))) if match else (name, 0)


def core_outputs(core_file):
    text = open(core_file).read()
    return set(re.findall(r'^\s*output\s+wire\s*(?:\[[^\]]*\])?\s*(\w+)', text, re.M))


def load_netlist(path):
    # Parsing takes minutes, so the circuit is kept beside the netlist for the next run.
    cache = path + '.pickle'
    sys.setrecursionlimit(1000000)
    if os.path.exists(cache) and os.path.getmtime(cache) > os.path.getmtime(path):
        with open(cache, 'rb') as stored:
            return pickle.load(stored)
    circuit = verilog.load(path)
    with open(cache, 'wb') as stored:
        pickle.dump(circuit, stored)
    return circuit


class Ports:
    """Netlist ports by base name, each a list of c locations from bit 0 up."""

    def __init__(self, circuit, sim):
        self.inputs = {}
        self.outputs = {}
        for position, node in enumerate(circuit.io_nodes):
            base, index = bit_name(node.name)
            if len(node.ins) == 0:
                table, location = self.inputs, sim.c_locs[sim.ppi_offset + position]
            else:
                table, location = self.outputs, sim.c_locs[sim.ppo_offset + position]
            table.setdefault(base, {})[index] = location
        for table in (self.inputs, self.outputs):
            for base, bits in table.items():
                table[base] = np.array([bits[i] for i in range(len(bits))], dtype=np.int64)

    def concat(self, table, names):
        missing = [name for name in names if name not in table]
        if missing:
            sys.exit(f'ports missing from the netlist: {missing}')
        return np.concatenate([table[name] for name in reversed(names)])


def read_trace(path, in_width, out_width, cycles):
    def bits(text, width):
        value = int(text, 16)
        raw = np.frombuffer(value.to_bytes((width + 7) // 8, 'little'), dtype=np.uint8)
        return np.unpackbits(raw, bitorder='little')[:width]

    with open(path) as trace:
        header = trace.readline().split()
        if [int(header[0]), int(header[1])] != [in_width, out_width]:
            sys.exit(f'trace widths {header} do not match the netlist ({in_width} {out_width})')
        inputs, outputs = [], []
        for line in trace:
            if len(inputs) == cycles:
                break
            fields = line.split()
            if len(fields) != 2 or 'x' in line.lower() or 'z' in line.lower():
                sys.exit(f'unparsed trace line {len(inputs) + 2}: {line.strip()[:80]}')
            inputs.append(bits(fields[0], in_width))
            outputs.append(bits(fields[1], out_width))
    return np.array(inputs), np.array(outputs)


class TagRam:
    """Four banks of read-first single-port rows, one copy per simulated machine."""

    def __init__(self, sims, nbytes):
        self.sims = sims
        self.nbytes = nbytes
        self.rows = {}
        self.rd_out = np.zeros((4, RAM_W, nbytes), dtype=np.uint8)
        self.rd_bank = np.zeros(sims, dtype=np.int64)

    def mask(self, selected):
        return np.packbits(selected.astype(np.uint8), bitorder='little')[:self.nbytes]

    def read_data(self):
        data = np.zeros((RAM_W, self.nbytes), dtype=np.uint8)
        for bank in np.unique(self.rd_bank):
            data |= self.rd_out[bank] & self.mask(self.rd_bank == bank)
        return data

    def clock(self, rd_en, rd_bank, rd_index, wr_en, wr_bank, wr_index, wr_data):
        for bank in range(4):
            wr = wr_en & (wr_bank == bank)
            rd = rd_en & (rd_bank == bank) & ~wr
            address = np.where(wr, wr_index, rd_index)
            active = wr | rd
            if not active.any():
                continue
            for index in np.unique(address[active]):
                selected = active & (address == index)
                keep = self.mask(selected)
                row = self.rows.get((bank, index), np.zeros((RAM_W, self.nbytes), dtype=np.uint8))
                self.rd_out[bank] = (self.rd_out[bank] & ~keep) | (row & keep)
                written = self.mask(selected & wr)
                if written.any():
                    self.rows[(bank, index)] = (row & ~written) | (wr_data & written)
        self.rd_bank = np.where(rd_en, rd_bank, self.rd_bank)


def unpack(c, locations, sims):
    return np.unpackbits(c[locations, 0, :], axis=-1, bitorder='little')[:, :sims]


def to_int(bits):
    return (bits.astype(np.int64) << np.arange(bits.shape[0])[:, None]).sum(axis=0)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('netlist')
    parser.add_argument('trace')
    parser.add_argument('--core', required=True, help='RTL of the core, for its output ports')
    parser.add_argument('--cycles', type=int, default=2000)
    parser.add_argument('--faults', type=int, default=0, help='sample size, 0 for every fault')
    parser.add_argument('--sims', type=int, default=1024)
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--report', required=True)
    args = parser.parse_args()
    start = time.time()

    # netlist and simulator
    circuit = load_netlist(args.netlist)
    sim = logic_sim.LogicSim(circuit, sims=args.sims, m=2, strip_forks=True)
    ports = Ports(circuit, sim)
    nbytes = sim.c.shape[-1]
    print(f'netlist: {len(circuit.cells)} cells, {len(sim.ops)} operations, '
          f'loaded in {time.time() - start:.0f} s', flush=True)

    # trace
    trace_in = ports.concat(ports.inputs, TRACE_INPUTS)
    trace_out = ports.concat(ports.outputs, TRACE_OUTPUTS)
    stimulus, expected = read_trace(args.trace, len(trace_in), len(trace_out), args.cycles)
    cycles = len(stimulus)
    if cycles < args.cycles:
        sys.exit(f'trace has {cycles} cycles, {args.cycles} asked for')

    # observation points
    core_ports = core_outputs(args.core)
    main_obs = np.concatenate([ports.outputs[name] for name in ports.outputs
                               if (name.startswith('main_') and name[5:] in core_ports)
                               or (name.startswith('u_lockstep.') and name != 'u_lockstep.tap_delayed')])
    shadow_obs = np.concatenate([ports.outputs[name] for name in ports.outputs
                                 if name.startswith('shadow_') and name[7:] in core_ports])
    ram_wr_obs = np.concatenate([ports.outputs[f'u_tag_ram.{name}']
                                 for name in ('wr_en', 'wr_bank', 'wr_index', 'wr_data')])
    divergence = ports.outputs['divergence'][0]
    fence = ports.outputs['status_fence'][0]
    ram = {name: ports.outputs[f'u_tag_ram.{name}'] for name in
           ('rd_en', 'rd_bank', 'rd_index', 'wr_en', 'wr_bank', 'wr_index', 'wr_data')}
    ram_rd_data = ports.inputs['u_tag_ram.rd_data']
    other_inputs = [loc for name, locs in ports.inputs.items() if name not in TRACE_INPUTS
                    and name not in ('clk', 'u_tag_ram.rd_data') for loc in locs]
    if other_inputs:
        sys.exit(f'{len(other_inputs)} netlist inputs are neither traced nor modelled')

    # fault list: every cell output of both cores and their delay lines
    op_position = {int(line): position for position, line in enumerate(sim.ops[:, 1])}
    scope = {}
    for name, cell in circuit.cells.items():
        path = name.removeprefix('$flatten\\').replace('\\', '')
        if path.startswith('u_core_main.'):
            copy = 'main'
        elif path.startswith('u_core_shadow.') or path.startswith('u_lockstep.u_tap.'):
            copy = 'shadow'
        elif re.match(r'u_lockstep\.(u_events\.)?u_cmp_', path) and cell.kind == 'DFF':
            copy = 'shadow' if '.shadow_' in path else 'main'
        else:
            continue
        if cell.kind in ('__fork__', 'input', 'output') or len(cell.outs) == 0 or cell.outs[0] is None:
            continue
        scope[name] = (copy, int(cell.outs[0]))
    faults = [(name, copy, line, value) for name, (copy, line) in sorted(scope.items())
              for value in (0, 1)]
    unsimulated = [fault for fault in faults if fault[2] not in op_position]
    if unsimulated:
        sys.exit(f'{len(unsimulated)} faults sit on lines without an operation, e.g. {unsimulated[0]}')
    total_faults = len(faults)
    rng = np.random.default_rng(args.seed)
    if 0 < args.faults < total_faults:
        faults = [faults[i] for i in sorted(rng.choice(total_faults, args.faults, replace=False))]
    print(f'faults: {total_faults} in scope, {len(faults)} simulated, {cycles} cycles', flush=True)

    # batches: slot 0 is the fault-free machine, and a line carries one fault per batch
    per_batch = args.sims - 1
    first = [f for i, f in enumerate(faults) if i == 0 or faults[i - 1][0] != f[0]]
    second = [f for i, f in enumerate(faults) if i > 0 and faults[i - 1][0] == f[0]]
    batches = [group[i:i + per_batch] for group in (first, second)
               for i in range(0, len(group), per_batch)]

    results = []
    toggle_rise = np.zeros(sim.c.shape[0], dtype=bool)
    toggle_fall = np.zeros(sim.c.shape[0], dtype=bool)
    for number, batch in enumerate(batches):
        batch = sorted(batch, key=lambda f: op_position[f[2]])
        slots = len(batch) + 1
        positions = [op_position[f[2]] for f in batch]
        bounds = [0] + positions + [len(sim.ops)]
        masks = np.zeros((len(batch), nbytes), dtype=np.uint8)
        for slot in range(1, slots):
            masks[slot - 1, slot >> 3] = 1 << (slot & 7)
        is_main = np.zeros(args.sims, dtype=bool)
        is_main[1:slots] = [f[1] == 'main' for f in batch]
        good_line = np.array([sim.c_locs[f[2]] for f in batch], dtype=np.int64)
        stuck = np.array([f[3] for f in batch], dtype=np.uint8)

        sim.c[...] = 0
        tag_ram = TagRam(args.sims, nbytes)
        state = {key: np.full(args.sims, -1, dtype=np.int64)
                 for key in ('detected', 'escaped', 'reached', 'ram_write', 'activated')}
        escape_ports = {}
        batch_start = time.time()
        for cycle in range(cycles):
            # inputs of this cycle, the same for every machine
            sim.c[trace_in, 0, :] = stimulus[cycle][:, None] * np.uint8(255)
            sim.c[ram_rd_data, 0, :] = tag_ram.read_data()

            # one propagation, split so that each segment carries one fault
            c_prop_2v_cpu(sim.ops[bounds[0]:bounds[1]], sim.c_locs, sim.c, -1, sim._full_mask, 2)
            for k in range(len(batch)):
                c_prop_2v_cpu(sim.ops[bounds[k + 1]:bounds[k + 2]], sim.c_locs, sim.c,
                              batch[k][2], masks[k], batch[k][3])

            # fault-free machine against the recorded trace
            good_out = unpack(sim.c, trace_out, 1)[:, 0]
            if not np.array_equal(good_out, expected[cycle]):
                wrong = np.flatnonzero(good_out != expected[cycle])
                names = sorted(name for name in TRACE_OUTPUTS
                               if np.isin(ports.outputs[name], trace_out[wrong]).any())
                sys.exit(f'fault-free netlist differs from the trace in cycle {cycle}: {names}')

            # toggles and fault activation of the fault-free machine
            if number == 0:
                values = (sim.c[:, 0, 0] & 1).astype(bool)
                if cycle > 0:
                    toggle_rise |= values & ~previous
                    toggle_fall |= ~values & previous
                previous = values
            good_values = sim.c[good_line, 0, 0] & 1
            newly = (good_values != stuck) & (state['activated'][1:slots] < 0)
            state['activated'][1:slots][newly] = cycle

            # differences from the fault-free machine
            def differs(locations):
                bits = unpack(sim.c, locations, args.sims)
                return (bits != bits[:, :1]).any(axis=0)

            own = unpack(sim.c, np.array([divergence, fence]), args.sims)
            fenced = (own[0] | own[1]).astype(bool)
            open_slots = (state['detected'] < 0) & (state['escaped'] < 0)
            open_slots[0] = False
            open_slots[slots:] = False
            reached = np.where(is_main, differs(main_obs), differs(shadow_obs))
            state['reached'][open_slots & reached & (state['reached'] < 0)] = cycle
            # a row write counts only where either machine writes
            writes = unpack(sim.c, ram['wr_en'], args.sims)[0].astype(bool)
            ram_diff = differs(ram_wr_obs) & (writes | writes[0]) & ~fenced & open_slots
            state['ram_write'][ram_diff & (state['ram_write'] < 0)] = cycle
            state['detected'][open_slots & own[0].astype(bool)] = cycle
            out_diff = differs(trace_out) & ~fenced & open_slots
            for slot in np.flatnonzero(out_diff):
                state['escaped'][slot] = cycle
                bits = unpack(sim.c, trace_out, args.sims)
                wrong = trace_out[bits[:, slot] != bits[:, 0]]
                escape_ports[slot] = sorted(name for name in TRACE_OUTPUTS
                                            if np.isin(ports.outputs[name], wrong).any())

            # clock edge: flops and tag RAM
            values = {key: unpack(sim.c, locs, args.sims) for key, locs in ram.items()}
            tag_ram.clock(values['rd_en'][0].astype(bool), to_int(values['rd_bank']),
                          to_int(values['rd_index']), values['wr_en'][0].astype(bool),
                          to_int(values['wr_bank']), to_int(values['wr_index']),
                          sim.c[ram['wr_data'], 0, :])
            sim.c[sim.ppi_c_locs] = sim.c[sim.ppo_c_locs]

            if number > 0 and not open_slots[1:slots].any():
                break
            if cycle % 500 == 499:
                print(f'batch {number + 1}: cycle {cycle + 1}, {time.time() - batch_start:.0f} s', flush=True)

        for slot, fault in enumerate(batch, start=1):
            record = {key: int(state[key][slot]) for key in state}
            record['ports'] = escape_ports.get(slot, [])
            results.append((fault, record))
        print(f'batch {number + 1}/{len(batches)}: {len(batch)} faults, {cycle + 1} cycles, '
              f'{time.time() - batch_start:.0f} s', flush=True)

    write_report(args, circuit, sim, scope, total_faults, results, toggle_rise, toggle_fall,
                 cycles, time.time() - start)


def write_report(args, circuit, sim, scope, total_faults, results, rise, fall, cycles, seconds):
    detected = [r for r in results if r[1]['detected'] >= 0]
    escaped = [r for r in results if r[1]['escaped'] >= 0]
    silent = [r for r in results if r[1]['detected'] < 0 and r[1]['escaped'] < 0
              and r[1]['reached'] < 0]
    masked = [r for r in results if r[1]['detected'] < 0 and r[1]['escaped'] < 0
              and r[1]['reached'] >= 0]
    never_active = [r for r in silent if r[1]['activated'] < 0]
    ram_only = [r for r in results if r[1]['ram_write'] >= 0 and r[1]['detected'] < 0]
    count = len(results)
    good = len(detected) + len(silent)
    share = good / count
    margin = 1.96 * math.sqrt(share * (1 - share) / count) if count < total_faults else 0.0

    # toggle coverage of the fault-free run over every cell output
    cell_lines = np.array([int(cell.outs[0]) for cell in circuit.cells.values()
                           if len(cell.outs) > 0 and cell.outs[0] is not None])
    scope_lines = np.array(sorted({line for _, line in scope.values()}))
    locations = sim.c_locs[cell_lines]
    toggled = rise[locations] & fall[locations]
    scope_toggled = rise[sim.c_locs[scope_lines]] & fall[sim.c_locs[scope_lines]]

    lines = [
        f'netlist cells: {len(circuit.cells)}',
        f'cycles: {cycles}',
        f'faults in scope: {total_faults}',
        f'faults simulated: {count}' + (' (random sample, seed %d)' % args.seed
                                        if count < total_faults else ''),
        f'detected: {len(detected)}',
        f'escaped: {len(escaped)}',
        f'never reaching an output of its copy: {len(silent)}',
        f'  of which never activated: {len(never_active)}',
        f'reaching an output of its copy, neither detected nor escaped: {len(masked)}',
        f'unfenced tag RAM write difference without detection: {len(ram_only)}',
        f'detected or never reaching an output: {100 * share:.2f} %'
        + (f' (95 % interval +-{100 * margin:.2f})' if margin else '') + ' against 99 %',
        f'detected alone: {100 * len(detected) / count:.2f} %',
        f'toggle coverage, every cell output: {100 * toggled.mean():.2f} %',
        f'toggle coverage, cells in scope: {100 * scope_toggled.mean():.2f} %',
        f'run time: {seconds:.0f} s',
    ]
    lines.append('escapes:')
    for fault, record in escaped:
        lines.append(f'  {fault[0]} stuck-at-{fault[3]} ({fault[1]} copy): cycle {record["escaped"]}, '
                     f'outputs {" ".join(record["ports"])}')
    lines.append('reaching an output, neither detected nor escaped:')
    for fault, record in masked:
        lines.append(f'  {fault[0]} stuck-at-{fault[3]} ({fault[1]} copy): first reached in cycle '
                     f'{record["reached"]}')
    lines.append('unfenced tag RAM write difference without detection:')
    for fault, record in ram_only:
        lines.append(f'  {fault[0]} stuck-at-{fault[3]} ({fault[1]} copy): cycle {record["ram_write"]}')
    with open(args.report, 'w') as report:
        report.write('\n'.join(lines) + '\n')
    print('\n'.join(lines[:15]))
    status = 'PASS' if not escaped and share >= 0.99 else 'FAIL'
    print(f'{status} kyupy')
    sys.exit(0 if status == 'PASS' else 1)


if __name__ == '__main__':
    main()

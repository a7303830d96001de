"""Stuck-at fault simulation of one slice's duplicated pipeline on a recorded port trace."""

import argparse
import gc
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
    with open(f'{cache}.{os.getpid()}', 'wb') as stored:
        pickle.dump(circuit, stored)
    os.replace(f'{cache}.{os.getpid()}', cache)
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


def read_trace(spec, in_width, out_width):
    path, _, count = spec.partition(':')
    cycles = int(count) if count else None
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
            if cycles is not None and len(inputs) == cycles:
                break
            fields = line.split()
            if len(fields) != 2 or 'x' in line.lower() or 'z' in line.lower():
                sys.exit(f'unparsed trace line {len(inputs) + 2}: {line.strip()[:80]}')
            inputs.append(bits(fields[0], in_width))
            outputs.append(bits(fields[1], out_width))
    if cycles is not None and len(inputs) < cycles:
        sys.exit(f'trace {path} has {len(inputs)} cycles, {cycles} asked for')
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


class RegFile:
    """A 1R1W register file with a bit write mask, read-first, one copy per simulated machine."""

    def __init__(self, sims, nbytes, width):
        self.sims = sims
        self.nbytes = nbytes
        self.width = width
        self.rows = {}
        self.rd_out = np.zeros((width, nbytes), dtype=np.uint8)

    def mask(self, selected):
        return np.packbits(selected.astype(np.uint8), bitorder='little')[:self.nbytes]

    def clock(self, rd_en, rd_row, wr_en, wr_row, wr_data, wr_mask):
        # the read sees the rows before this edge's write
        data = self.rd_out
        for row in np.unique(rd_row[rd_en]):
            keep = self.mask(rd_en & (rd_row == row))
            stored = self.rows.get(row, np.zeros((self.width, self.nbytes), dtype=np.uint8))
            data = (data & ~keep) | (stored & keep)
        for row in np.unique(wr_row[wr_en]):
            written = self.mask(wr_en & (wr_row == row)) & wr_mask
            stored = self.rows.get(row, np.zeros((self.width, self.nbytes), dtype=np.uint8))
            self.rows[row] = (stored & ~written) | (wr_data & written)
        self.rd_out = data


def clock_regfiles(sim, models, regfile_ports, sims):
    for macro, model in models.items():
        names = regfile_ports[macro]
        model.clock(unpack(sim.c, names['rd_en'], sims)[0].astype(bool),
                    to_int(unpack(sim.c, names['rd_row'], sims)),
                    unpack(sim.c, names['wr_en'], sims)[0].astype(bool),
                    to_int(unpack(sim.c, names['wr_row'], sims)),
                    sim.c[names['wr_data'], 0, :], sim.c[names['wr_mask'], 0, :])


def unpack(c, locations, sims):
    return np.unpackbits(c[locations, 0, :], axis=-1, bitorder='little')[:, :sims]


def to_int(bits):
    return (bits.astype(np.int64) << np.arange(bits.shape[0])[:, None]).sum(axis=0)


def observed(ports, names):
    """Locations of the given output ports, and the port name of every bit."""
    missing = [name for name in names if name not in ports.outputs]
    if missing:
        sys.exit(f'ports missing from the netlist: {missing}')
    locations = np.concatenate([ports.outputs[name] for name in names])
    labels = np.array([name for name in names for _ in ports.outputs[name]])
    return locations, labels


# Each payload port of a core and the valid that qualifies it, by name prefix
VALIDS = {'m_snp_': 'm_snp_valid', 'm_rsp_': 'm_rsp_valid', 'm_dat_': 'm_dat_valid',
          'ar_': 'ar_valid', 'aw_': 'aw_valid', 'w_': 'w_valid', 'ram_rd_': 'ram_rd_en',
          'ram_wr_': 'ram_wr_en', 'acc_': 'acc_valid', 'rel_': 'rel_valid',
          'ev_move_': 'ev_move_valid', 'rdq_rel_': 'rdq_rel_valid',
          'ev_axi_err_': 'ev_axi_err_valid', 'ev_proto_err_': 'ev_proto_err_valid',
          'quar_': 'quar_valid', 'ev_ecc_': 'ev_ecc_ce_valid ev_ecc_ue_valid'}


def explain(sim, batch, slots, differing_slots, is_main, cycle, main, shadow, explained):
    """Print the ports at which a selected fault differs, each with its valid in both machines."""
    for slot in np.flatnonzero(differing_slots[:slots]):
        locations, labels = main if is_main[slot] else shadow
        bits = unpack(sim.c, locations, slot + 1)
        names = sorted(set(labels[bits[:, slot] != bits[:, 0]]))
        notes = []
        qualified = False
        for name in names:
            # a valid of two bits, or two valids, counts as high when any bit is
            if name.startswith('u_lockstep.'):
                root = name.removesuffix('_delayed').removesuffix('_flit')
                valids = [root + end for end in ('_valid_delayed', '_en_delayed') if root + end in labels]
            else:
                prefix, base = re.fullmatch(r'(main_|shadow_)(.*)', name).groups()
                group = max((key for key in VALIDS if base.startswith(key)), key=len, default=None)
                valids = [prefix + valid for valid in VALIDS[group].split()] if group else []
            valids = [valid for valid in valids if valid != name]
            if valids:
                selected = np.isin(labels, valids)
                good, faulty = int(bits[selected, 0].any()), int(bits[selected, slot].any())
                notes.append(f'{name} (valid {good}/{faulty})')
                qualified = qualified or good or faulty
            else:
                notes.append(name)
                qualified = True
        count, with_valid = explained.get(slot, (0, 0))
        explained[slot] = (count + 1, with_valid + qualified)
        if count < 6:
            print(f'  {batch[slot - 1][0]} stuck-at-{batch[slot - 1][3]}: cycle {cycle}: '
                  + ', '.join(notes), flush=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('netlist', nargs='?')
    parser.add_argument('traces', nargs='*', help='port traces, each PATH or PATH:CYCLES')
    parser.add_argument('--core', help='RTL of the core, for its output ports')
    parser.add_argument('--faults', type=int, default=0, help='sample size, 0 for every fault')
    parser.add_argument('--sims', type=int, default=1024)
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--shard', default='0/1', help='I/N runs every Nth batch from batch I')
    parser.add_argument('--partial', help='result file of this shard')
    parser.add_argument('--merge', nargs='+', help='result files of every shard, for the report')
    parser.add_argument('--report')
    parser.add_argument('--toggles', action='store_true', help='run the fault-free machine alone, '
                        'and print for each trace the cycles it can give and the toggle coverage')
    parser.add_argument('--select', help='simulate only the faults named in this file, as the report '
                        'names them, and print where each differs at its copy')
    args = parser.parse_args()
    if args.merge:
        sys.exit(write_report(args.report, [load_partial(path) for path in args.merge]))
    if not (args.netlist and args.traces and args.core and (args.partial or args.toggles)):
        parser.error('a netlist, at least one trace, --core and --partial are needed')
    shard, shards = (int(value) for value in args.shard.split('/'))
    start = time.time()

    # netlist and simulator
    circuit = load_netlist(args.netlist)
    sim = logic_sim.LogicSim(circuit, sims=args.sims, m=2, strip_forks=True)
    ports = Ports(circuit, sim)
    nbytes = sim.c.shape[-1]
    print(f'netlist: {len(circuit.cells)} cells, {len(sim.ops)} operations, '
          f'loaded in {time.time() - start:.0f} s', flush=True)

    # traces, each a run from zero state
    trace_in = ports.concat(ports.inputs, TRACE_INPUTS)
    trace_out, out_labels = observed(ports, list(reversed(TRACE_OUTPUTS)))
    segments = [read_trace(spec, len(trace_in), len(trace_out)) for spec in args.traces]
    cycles = sum(len(stimulus) for stimulus, _ in segments)

    # observation points
    core_ports = core_outputs(args.core)
    main_obs, main_labels = observed(ports, [
        name for name in ports.outputs
        if (name.startswith('main_') and name[5:] in core_ports)
        or (name.startswith('u_lockstep.') and name != 'u_lockstep.tap_delayed')])
    shadow_obs, shadow_labels = observed(ports, [
        name for name in ports.outputs if name.startswith('shadow_') and name[7:] in core_ports])
    ram_wr_obs = np.concatenate([ports.outputs[f'u_tag_ram.{name}']
                                 for name in ('wr_en', 'wr_bank', 'wr_index', 'wr_data')])
    divergence = ports.outputs['divergence'][0]
    fence = ports.outputs['status_fence'][0]
    ram = {name: ports.outputs[f'u_tag_ram.{name}'] for name in
           ('rd_en', 'rd_bank', 'rd_index', 'wr_en', 'wr_bank', 'wr_index', 'wr_data')}
    ram_rd_data = ports.inputs['u_tag_ram.rd_data']

    # the line-data buffer's register files
    regfiles = sorted(name.removesuffix('.rd_data') for name in ports.inputs
                      if name.endswith('.rd_data') and name != 'u_tag_ram.rd_data')
    regfile_ports = {macro: {name: ports.outputs[f'{macro}.{name}'] for name in
                             ('rd_en', 'rd_row', 'wr_en', 'wr_row', 'wr_data', 'wr_mask')}
                     for macro in regfiles}
    regfile_wr_obs = {macro: np.concatenate([ports.outputs[f'{macro}.{name}'] for name in
                                             ('wr_en', 'wr_row', 'wr_data', 'wr_mask')])
                      for macro in regfiles}
    modelled = {'clk', 'u_tag_ram.rd_data'} | {f'{macro}.rd_data' for macro in regfiles}
    other_inputs = [loc for name, locs in ports.inputs.items() if name not in TRACE_INPUTS
                    and name not in modelled for loc in locs]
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
    if args.select:
        wanted = set(re.findall(r'^\s*(\S+) stuck-at-([01])', open(args.select).read(), re.M))
        faults = [fault for fault in faults if (fault[0], str(fault[3])) in wanted]
        if len(faults) != len(wanted):
            sys.exit(f'{len(wanted) - len(faults)} selected faults are not in scope')
    elif args.toggles:
        faults = []
    elif 0 < args.faults < total_faults:
        faults = [faults[i] for i in sorted(rng.choice(total_faults, args.faults, replace=False))]

    # batches: slot 0 is the fault-free machine, and a line carries one fault per batch. The
    # faults are dealt out in turn, so that the two faults of a line land in different batches.
    per_batch = args.sims - 1
    count = math.ceil(len(faults) / per_batch)
    if count == 1 and len({fault[2] for fault in faults}) < len(faults):
        count = 2
    batches = [faults[number::count] for number in range(count)]
    if any(len({fault[2] for fault in batch}) < len(batch) for batch in batches):
        sys.exit('a batch holds two faults on one line')
    mine = list(range(shard, len(batches), shards))
    print(f'faults: {total_faults} in scope, {len(faults)} simulated in {len(batches)} batches, '
          f'batches {mine} here, {cycles} cycles in {len(segments)} traces', flush=True)

    # toggles of every cell output and of the cells in scope, from the fault-free machine
    cell_lines = np.array([int(cell.outs[0]) for cell in circuit.cells.values()
                           if len(cell.outs) > 0 and cell.outs[0] is not None])
    scope_lines = np.array(sorted({line for _, line in scope.values()}))
    core_lines = np.array(sorted({line for name, (_, line) in scope.items()
                                  if re.match(r'u_core_(main|shadow)\.',
                                              name.removeprefix('$flatten\\').replace('\\', ''))}))
    toggle_rise = np.zeros(sim.c.shape[0], dtype=bool)
    toggle_fall = np.zeros(sim.c.shape[0], dtype=bool)

    # The parsed circuit takes more memory than the simulator, and only its size is needed now.
    cell_count = len(circuit.cells)
    del circuit, scope
    sim.circuit = None
    gc.collect()

    # Toggle survey: each trace runs until the fault-free netlist departs from it, diverges or
    # fences, which a test that injects into RTL state or fences slice 0 on purpose will do.
    if args.toggles:
        def percent(lines):
            return 100 * (toggle_rise[sim.c_locs[lines]] & toggle_fall[sim.c_locs[lines]]).mean()

        used = 0
        for spec, (stimulus, expected) in zip(args.traces, segments):
            sim.c[...] = 0
            tag_ram = TagRam(args.sims, nbytes)
            models = {macro: RegFile(args.sims, nbytes, 64) for macro in regfiles}
            previous = None
            stop = 'end of trace'
            for step in range(len(stimulus)):
                sim.c[trace_in, 0, :] = stimulus[step][:, None] * np.uint8(255)
                sim.c[ram_rd_data, 0, :] = tag_ram.read_data()
                for macro, model in models.items():
                    sim.c[ports.inputs[f'{macro}.rd_data'], 0, :] = model.rd_out
                c_prop_2v_cpu(sim.ops, sim.c_locs, sim.c, -1, sim._full_mask, 2)
                good_out = unpack(sim.c, trace_out, 1)[:, 0]
                own = unpack(sim.c, np.array([divergence, fence]), 1)[:, 0]
                if not np.array_equal(good_out, expected[step]):
                    names = sorted(set(out_labels[good_out != expected[step]]))
                    stop = f'departs from the trace at {" ".join(names[:4])}'
                    break
                if own.any():
                    stop = 'diverges' if own[0] else 'fences'
                    break
                values = (sim.c[:, 0, 0] & 1).astype(bool)
                if previous is not None:
                    toggle_rise |= values & ~previous
                    toggle_fall |= ~values & previous
                previous = values
                values = {key: unpack(sim.c, locs, args.sims) for key, locs in ram.items()}
                tag_ram.clock(values['rd_en'][0].astype(bool), to_int(values['rd_bank']),
                              to_int(values['rd_index']), values['wr_en'][0].astype(bool),
                              to_int(values['wr_bank']), to_int(values['wr_index']),
                              sim.c[ram['wr_data'], 0, :])
                clock_regfiles(sim, models, regfile_ports, args.sims)
                sim.c[sim.ppi_c_locs] = sim.c[sim.ppo_c_locs]
            else:
                step = len(stimulus)
            used += step
            print(f'{spec}: {step} of {len(stimulus)} cycles usable ({stop} in cycle {step}); '
                  f'after it {used} cycles, toggle coverage: cores {percent(core_lines):.2f} %, '
                  f'in scope {percent(scope_lines):.2f} %, every cell {percent(cell_lines):.2f} %',
                  flush=True)
        return

    results = []
    batch_times = []
    for number in mine:
        batch = sorted(batches[number], key=lambda f: op_position[f[2]])
        count_toggles = number == mine[0]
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

        state = {key: np.full(args.sims, -1, dtype=np.int64)
                 for key in ('detected', 'escaped', 'reached', 'ram_write', 'activated')}
        escape_ports = {}
        reach_ports = {}
        explained = {}
        batch_start = time.time()
        cycle = 0
        for stimulus, expected in segments:
            # every trace starts from zero flops and an empty tag RAM, as it was recorded
            sim.c[...] = 0
            tag_ram = TagRam(args.sims, nbytes)
            models = {macro: RegFile(args.sims, nbytes, 64) for macro in regfiles}
            previous = None
            for step in range(len(stimulus)):
                # inputs of this cycle, the same for every machine
                sim.c[trace_in, 0, :] = stimulus[step][:, None] * np.uint8(255)
                sim.c[ram_rd_data, 0, :] = tag_ram.read_data()
                for macro, model in models.items():
                    sim.c[ports.inputs[f'{macro}.rd_data'], 0, :] = model.rd_out

                # one propagation, split so that each segment carries one fault
                c_prop_2v_cpu(sim.ops[bounds[0]:bounds[1]], sim.c_locs, sim.c, -1, sim._full_mask, 2)
                for k in range(len(batch)):
                    c_prop_2v_cpu(sim.ops[bounds[k + 1]:bounds[k + 2]], sim.c_locs, sim.c,
                                  batch[k][2], masks[k], batch[k][3])

                # fault-free machine against the recorded trace
                good_out = unpack(sim.c, trace_out, 1)[:, 0]
                if not np.array_equal(good_out, expected[step]):
                    names = sorted(set(out_labels[good_out != expected[step]]))
                    sys.exit(f'fault-free netlist differs from the trace in cycle {cycle}: {names}')
                own = unpack(sim.c, np.array([divergence, fence]), args.sims)
                if own[0, 0] or own[1, 0]:
                    sys.exit(f'fault-free netlist is fenced or diverges in cycle {cycle}')

                # toggles and fault activation of the fault-free machine
                if count_toggles:
                    values = (sim.c[:, 0, 0] & 1).astype(bool)
                    if previous is not None:
                        toggle_rise |= values & ~previous
                        toggle_fall |= ~values & previous
                    previous = values
                good_values = sim.c[good_line, 0, 0] & 1
                newly = (good_values != stuck) & (state['activated'][1:slots] < 0)
                state['activated'][1:slots][newly] = cycle

                # differences from the fault-free machine, on the packed bytes first
                def differs(locations):
                    packed = sim.c[locations, 0, :]
                    good = np.where(packed[:, :1] & 1, np.uint8(255), np.uint8(0))
                    return np.unpackbits(np.bitwise_or.reduce(packed ^ good, axis=0),
                                         bitorder='little')[:args.sims].astype(bool)

                def differing(locations, labels, slot):
                    bits = unpack(sim.c, locations, args.sims)
                    return sorted(set(labels[bits[:, slot] != bits[:, 0]]))

                fenced = (own[0] | own[1]).astype(bool)
                open_slots = (state['detected'] < 0) & (state['escaped'] < 0)
                open_slots[0] = False
                open_slots[slots:] = False
                reached = np.where(is_main, differs(main_obs), differs(shadow_obs))
                if args.select:
                    explain(sim, batch, slots, open_slots & reached, is_main, cycle,
                            (main_obs, main_labels), (shadow_obs, shadow_labels), explained)
                for slot in np.flatnonzero(open_slots & reached & (state['reached'] < 0)):
                    state['reached'][slot] = cycle
                    reach_ports[slot] = (differing(main_obs, main_labels, slot) if is_main[slot]
                                         else differing(shadow_obs, shadow_labels, slot))
                # a row write counts only where either machine writes
                writes = unpack(sim.c, ram['wr_en'], args.sims)[0].astype(bool)
                ram_diff = differs(ram_wr_obs) & (writes | writes[0])
                for macro, locations in regfile_wr_obs.items():
                    writes = unpack(sim.c, regfile_ports[macro]['wr_en'], args.sims)[0].astype(bool)
                    ram_diff |= differs(locations) & (writes | writes[0])
                ram_diff &= ~fenced & open_slots
                state['ram_write'][ram_diff & (state['ram_write'] < 0)] = cycle
                state['detected'][open_slots & own[0].astype(bool)] = cycle
                for slot in np.flatnonzero(differs(trace_out) & ~fenced & open_slots):
                    state['escaped'][slot] = cycle
                    escape_ports[slot] = differing(trace_out, out_labels, slot)

                # clock edge: flops and tag RAM
                values = {key: unpack(sim.c, locs, args.sims) for key, locs in ram.items()}
                tag_ram.clock(values['rd_en'][0].astype(bool), to_int(values['rd_bank']),
                              to_int(values['rd_index']), values['wr_en'][0].astype(bool),
                              to_int(values['wr_bank']), to_int(values['wr_index']),
                              sim.c[ram['wr_data'], 0, :])
                clock_regfiles(sim, models, regfile_ports, args.sims)
                sim.c[sim.ppi_c_locs] = sim.c[sim.ppo_c_locs]

                cycle += 1
                if cycle % 500 == 0:
                    print(f'batch {number + 1}: cycle {cycle}, {time.time() - batch_start:.0f} s',
                          flush=True)
                if not count_toggles and not open_slots[1:slots].any():
                    break
            if not count_toggles and not open_slots[1:slots].any():
                break

        for slot, (count, with_valid) in sorted(explained.items()):
            print(f'{batch[slot - 1][0]} stuck-at-{batch[slot - 1][3]}: differs in {count} cycles, '
                  f'{with_valid} of them with a valid high or at a port without one', flush=True)
        for slot, fault in enumerate(batch, start=1):
            record = {key: int(state[key][slot]) for key in state}
            record['ports'] = escape_ports.get(slot, [])
            record['reach_ports'] = reach_ports.get(slot, [])
            results.append((fault[:2] + fault[3:], record))
        batch_times.append((len(batch), cycle, time.time() - batch_start))
        print(f'batch {number + 1}/{len(batches)}: {len(batch)} faults, {cycle} cycles, '
              f'{time.time() - batch_start:.0f} s', flush=True)

    partial = {
        'cells': cell_count, 'cycles': cycles, 'traces': args.traces,
        'total_faults': total_faults, 'sampled': len(faults), 'seed': args.seed,
        'selected': bool(args.select),
        'sims': args.sims, 'batches': len(batches), 'shard': args.shard, 'results': results,
        'batch_times': batch_times, 'seconds': time.time() - start,
        'cell_rise': toggle_rise[sim.c_locs[cell_lines]], 'cell_fall': toggle_fall[sim.c_locs[cell_lines]],
        'scope_rise': toggle_rise[sim.c_locs[scope_lines]],
        'scope_fall': toggle_fall[sim.c_locs[scope_lines]],
        'core_rise': toggle_rise[sim.c_locs[core_lines]],
        'core_fall': toggle_fall[sim.c_locs[core_lines]]}
    with open(args.partial, 'wb') as stored:
        pickle.dump(partial, stored)


def load_partial(path):
    with open(path, 'rb') as stored:
        return pickle.load(stored)


def write_report(path, partials):
    first = partials[0]
    for key in ('cells', 'cycles', 'traces', 'total_faults', 'sampled', 'seed', 'sims', 'batches'):
        if any(partial[key] != first[key] for partial in partials):
            return f'shard results differ in {key}'
    runs = []
    for partial in partials:
        shard, shards = (int(value) for value in partial['shard'].split('/'))
        runs += range(shard, first['batches'], shards)
    if sorted(runs) != list(range(first['batches'])):
        return 'the shard results do not cover every batch exactly once'
    results = [result for partial in partials for result in partial['results']]
    if len(results) != first['sampled']:
        return f'{len(results)} fault results, {first["sampled"]} expected'

    detected = [r for r in results if r[1]['detected'] >= 0]
    escaped = [r for r in results if r[1]['escaped'] >= 0]
    silent = [r for r in results if r[1]['detected'] < 0 and r[1]['escaped'] < 0
              and r[1]['reached'] < 0]
    masked = [r for r in results if r[1]['detected'] < 0 and r[1]['escaped'] < 0
              and r[1]['reached'] >= 0]
    never_active = [r for r in silent if r[1]['activated'] < 0]
    ram_only = [r for r in results if r[1]['ram_write'] >= 0 and r[1]['detected'] < 0]
    count = len(results)
    total_faults = first['total_faults']
    good = len(detected) + len(silent)
    share = good / count
    sample = count < total_faults and not first.get('selected')
    margin = 1.96 * math.sqrt(share * (1 - share) / count) if sample else 0.0

    # toggle coverage over every cell output and over the cells in scope
    def coverage(kind):
        rise = np.any([partial[f'{kind}_rise'] for partial in partials], axis=0)
        fall = np.any([partial[f'{kind}_fall'] for partial in partials], axis=0)
        return 100 * (rise & fall).mean()

    # time per full batch, from the batches that ran every cycle
    full = [seconds for faults, cycles, seconds in
            (t for partial in partials for t in partial['batch_times'])
            if faults == first['sims'] - 1 and cycles == first['cycles']]
    batch_seconds = sum(full) / len(full) if full else 0.0
    full_batches = 2 * math.ceil(total_faults / 2 / (first['sims'] - 1))

    lines = [
        f'netlist cells: {first["cells"]}',
        f'traces: {" ".join(first["traces"])}',
        f'cycles: {first["cycles"]}',
        f'faults in scope: {total_faults}',
        f'faults simulated: {count}' + (' (random sample, seed %d)' % first['seed'] if sample
                                        else ' (selected list)' if first.get('selected') else ''),
        f'detected: {len(detected)}',
        f'escaped: {len(escaped)}',
        f'never reaching an output of its copy: {len(silent)}',
        f'  of which never activated: {len(never_active)}',
        f'reaching an output of its copy, neither detected nor escaped: {len(masked)}',
        f'unfenced RAM write difference without detection: {len(ram_only)}',
        f'detected or never reaching an output: {100 * share:.2f} %'
        + (f' (95 % interval +-{100 * margin:.2f})' if margin else '') + ' against 99 %',
        f'detected alone: {100 * len(detected) / count:.2f} %',
        f'toggle coverage, every cell output: {coverage("cell"):.2f} %',
        f'toggle coverage, cells in scope: {coverage("scope"):.2f} %',
        f'toggle coverage, cells of the two cores: {coverage("core"):.2f} %',
        f'batches: {first["batches"]} of {first["sims"] - 1} faults in {len(partials)} processes, '
        f'{batch_seconds:.0f} s per full batch, every fault would take {full_batches} batches',
        f'run time: {max(partial["seconds"] for partial in partials):.0f} s',
    ]
    summary = len(lines)
    lines.append('escapes:')
    for fault, record in escaped:
        lines.append(f'  {fault[0]} stuck-at-{fault[2]} ({fault[1]} copy): cycle {record["escaped"]}, '
                     f'outputs {" ".join(record["ports"])}')
    lines.append('reaching an output, neither detected nor escaped:')
    for fault, record in masked:
        lines.append(f'  {fault[0]} stuck-at-{fault[2]} ({fault[1]} copy): first reached in cycle '
                     f'{record["reached"]} at {" ".join(record["reach_ports"])}')
    lines.append('unfenced RAM write difference without detection:')
    for fault, record in ram_only:
        lines.append(f'  {fault[0]} stuck-at-{fault[2]} ({fault[1]} copy): cycle {record["ram_write"]}')
    with open(path, 'w') as report:
        report.write('\n'.join(lines) + '\n')
    print('\n'.join(lines[:summary]))
    status = 'PASS' if not escaped and share >= 0.99 else 'FAIL'
    print(f'{status} kyupy')
    return 0 if status == 'PASS' else 1


if __name__ == '__main__':
    main()

#!/usr/bin/env python3
"""Takes the reset synchronizer out of a flat netlist, for an equivalence check in two parts.

split_reset_sync.py NETLIST INSTANCE MODULE MAIN_OUT SYNC_OUT

The synchronizer's flops (cells named INSTANCE.chain[k]) and the buffers and
inverters between them go into SYNC_OUT as MODULE with the ports clk, rst_n_in
and rst_n_out, as nks_reset_sync has them. MAIN_OUT is the rest of the
netlist with an instance of MODULE in their place and an inverter from its
rst_n_out to the net that the last flop's QN drove. Tie cells that the
synchronizer reads are copied into SYNC_OUT.
"""
import re
import sys

INVERTER = 'INVx1_ASAP7_75t_R'
PASS_CELLS = re.compile(r'^(BUF|INV|HB)\w*_ASAP7_75t_R$')
TIE_CELLS = re.compile(r'^TIE(HI|LO)\w*_ASAP7_75t_R$')
OUTPUT_PINS = {'Y', 'QN', 'Q', 'H', 'L', 'CON', 'SN'}
STAGE = re.compile(r'chain\[(\d+)\]\$')


def fail(message):
    sys.exit(f'split_reset_sync.py: {message}')


def parse(text):
    match = re.search(r'^(.*?\bmodule\s+(\S+?)\s*\(.*?\);)(.*)\bendmodule\b(.*)$', text, re.S)
    if not match:
        fail('no module in the netlist')
    head, top, body, tail = match.group(1), match.group(2), match.group(3), match.group(4)
    if re.search(r'\bmodule\b', tail):
        fail('the netlist holds more than one module')
    statements = []
    for statement in re.split(r';', body):
        if not statement.strip():
            continue
        words = statement.split()
        if words[0] in ('wire', 'input', 'output', 'inout', 'assign', 'reg', 'supply0', 'supply1'):
            statements.append({'kind': 'other', 'text': statement})
            continue
        cell = re.match(r'\s*(\S+)\s+(\\\S+\s|\S+)\s*\((.*)\)\s*$', statement, re.S)
        if not cell:
            fail(f'statement not read: {statement.strip()[:80]}')
        pins = {}
        for pin, net in re.findall(r'\.(\w+)\(\s*([^()]*?)\s*\)', cell.group(3)):
            pins[pin] = net
        statements.append({'kind': 'cell', 'type': cell.group(1), 'name': cell.group(2).strip(), 'pins': pins,
                           'text': statement})
    return head, top, statements


def main():
    netlist, instance, module, main_out, sync_out = sys.argv[1:6]
    head, top, statements = parse(open(netlist).read())
    cells = [s for s in statements if s['kind'] == 'cell']
    drivers = {}
    readers = {}
    for cell in cells:
        for pin, net in cell['pins'].items():
            if pin in OUTPUT_PINS:
                drivers[net] = cell
            else:
                readers.setdefault(net, []).append(cell)

    # Flops of the chain, by stage
    prefix = '\\' + instance + '.'
    stages = {}
    for cell in cells:
        if cell['name'].startswith(prefix) and not TIE_CELLS.match(cell['type']):
            stage = STAGE.search(cell['name'])
            if not stage or 'DFF' not in cell['type']:
                fail(f'unexpected cell {cell["name"]} of {cell["type"]} in the synchronizer')
            stages[int(stage.group(1))] = cell
    if sorted(stages) != list(range(len(stages))) or len(stages) < 2:
        fail(f'synchronizer stages found: {sorted(stages)}')
    flops = [stages[k] for k in sorted(stages)]
    clocks = {flop['pins']['CLK'] for flop in flops}
    resets = {flop['pins']['RESETN'] for flop in flops}
    if len(resets) != 1:
        fail(f'the stages are cleared from several nets: {sorted(resets)}')
    reset_in = resets.pop()
    clock = flops[-1]['pins']['CLK']

    # Buffers and inverters from one stage to the next, followed back from each D
    moved = {id(flop): flop for flop in flops}
    inputs = {}
    for flop in flops:
        for pin, net in flop['pins'].items():
            if pin in ('CLK', 'RESETN') or pin in OUTPUT_PINS:
                continue
            while True:
                driver = drivers.get(net)
                if driver is None:
                    fail(f'{flop["name"]} pin {pin} reads {net}, which nothing drives')
                if id(driver) in moved:
                    break
                if TIE_CELLS.match(driver['type']):
                    inputs[net] = driver
                    break
                if not PASS_CELLS.match(driver['type']) or len(readers.get(net, [])) != 1:
                    fail(f'{flop["name"]} pin {pin} reaches {driver["name"]} of {driver["type"]}')
                moved[id(driver)] = driver
                net = driver['pins']['A']
    for cell in moved.values():
        if cell in flops:
            continue
        out = [n for p, n in cell['pins'].items() if p in OUTPUT_PINS][0]
        if any(id(r) not in moved for r in readers.get(out, [])):
            fail(f'{cell["name"]} between the stages is read outside the synchronizer')
    for flop in flops[:-1]:
        if any(id(r) not in moved for r in readers.get(flop['pins']['QN'], [])):
            fail(f'{flop["name"]} is read outside the synchronizer')
    # A tie read by the synchronizer alone moves with it, and a shared one is copied
    for net, tie in list(inputs.items()):
        if all(id(reader) in moved for reader in readers.get(net, [])):
            moved[id(tie)] = tie
            del inputs[net]
    for cell in cells:
        if cell['name'].startswith(prefix) and id(cell) not in moved:
            fail(f'{cell["name"]} is named in the synchronizer but is read outside it')
    last_q = flops[-1]['pins']['QN']

    # MAIN: the synchronizer as one instance, and an inverter back to QN
    kept = [s['text'] for s in statements if s['kind'] == 'other' or id(s) not in moved]
    boxed = f'rst_n_sync_out'
    kept.append(f'\n  wire {boxed}')
    kept.append(f'\n  {module} {prefix[:-1]}  (\n    .clk({clock}),\n    .rst_n_in({reset_in}),\n'
                f'    .rst_n_out({boxed})\n  )')
    kept.append(f'\n  {INVERTER} {prefix}cut_inverter  (\n    .A({boxed}),\n    .Y({last_q})\n  )')
    with open(main_out, 'w') as handle:
        handle.write(head + ';'.join(kept) + ';\nendmodule\n')

    # SYNCHRONIZER: its flops, the cells between them and copies of its ties
    nets = set()
    body = []
    for cell in list(moved.values()) + list(inputs.values()):
        text = cell['text']
        for pin, net in cell['pins'].items():
            if net == clock or net in clocks:
                text = re.sub(r'\.' + pin + r'\(\s*' + re.escape(net) + r'\s*\)', f'.{pin}(clk)', text)
            elif net == reset_in:
                text = re.sub(r'\.' + pin + r'\(\s*' + re.escape(net) + r'\s*\)', f'.{pin}(rst_n_in)', text)
            else:
                nets.add(net)
        body.append(text)
    body.append(f'\n  {INVERTER} cut_inverter  (\n    .A({last_q}),\n    .Y(rst_n_out)\n  )')
    with open(sync_out, 'w') as handle:
        handle.write(f'module {module}(clk, rst_n_in, rst_n_out);\n  input clk;\n  input rst_n_in;\n'
                     f'  output rst_n_out;\n')
        for net in sorted(nets):
            handle.write(f'  wire {net} ;\n')
        handle.write(';'.join(body) + ';\nendmodule\n')
    print(f'{len(flops)} stages and {len(moved) - len(flops)} other cells taken out of {top}, {len(inputs)} ties copied')


if __name__ == '__main__':
    main()

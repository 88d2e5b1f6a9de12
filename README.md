# Soursop-SCL

Soursop-SCL is a 5G NR downlink-control polar decoder. It runs CRC-aided
successive-cancellation list decoding with eight paths on mother codes of 32
to 512 bits, recovers the rate from up to 2,048 received soft bits, checks the
RNTI-masked CRC and prunes paths on the distributed CRC bits. It is built for
least area on ASAP7 at 320 MHz, and a handset modem places four instances, one
per aggregated downlink carrier.

This is release 1.0. Every feature below is built, every target of the
measured results is met, and the known issues at the end are final for this
release.

```
 job AXIS ─► sop_host: descriptor queue (16) ─► sequencer ──────► result queue ─► result AXIS
 AXI-Lite ◄► sop_host registers, o_irq          │      ▲ done          ▲ payload
                                                ▼      │               │
 LLR AXIS ─► sop_ratercv ─► channel buffers 0/1 ─┐     │               │
             sop_pattern ─► leaf-type tables 0/1 ┤     │               │
                                                 ▼     │               │
           sop_scu (tree walk, 64 f/g, LLR banks, partial sums) ───────┤
             │ leaf LLRs           ▲ row pointers                      │
             ▼                     │                                   │
           sop_select ─survivors─► sop_pathmem (pointers, history, traceback)
             ▲ kills │ metrics                 ▲ winner
             └──── sop_crc (syndromes, pruning, winner) ─┘
```

## Features

- AXI4-Lite register port, 64-bit job, LLR and result streams, one interrupt.
- Mother code length and rate-matching mode (repetition, puncturing,
  shortening) from K and E as in 3GPP TS 38.212, K from 1 to 140 and E up to
  2,048.
- Rate recovery with saturating combining of repeated soft bits into two
  channel buffers, so the next candidate loads while one decodes.
- List decoding with L = 8, min-sum f, 8-bit internal LLRs, 12-bit saturating
  metrics and the unordered 48-cell selection network of "Efficient Sorting
  Architecture for Successive-Cancellation List Decoding of Polar Codes".
- Lazy copy of LLR rows and partial sums through a row-pointer table.
- Pruning at every distributed CRC bit, early stop when no path is left, and
  the RNTI-masked CRC check with a winner by metric and order value.
- One result per descriptor in descriptor order, including bad descriptors and
  length errors.

The ports, registers, formats and rules are in `doc/interface.rst`, the
microarchitecture in `doc/design.rst` and the design-review table in
`doc/design_review.rst`. Software sees the registers through `sw/sop_regs.h`.

## Layout

| folder | contents |
|---|---|
| `rtl/` | SystemVerilog RTL, `sop_top.f` file list |
| `dv/tb/` | top-level testbench (bus-functional models, scoreboard, watchdog) |
| `dv/unit/` | unit testbenches of sop_ratercv, sop_pattern, sop_scu, the f/g element, sop_select, and sop_select with sop_crc |
| `dv/gls/` | macro, flop and clock-gate models for netlist simulation, and the reset testbench of the netlist |
| `dv/formal/` | SymbiYosys proofs |
| `dv/coverage/` | coverage exclusions, each with its reason |
| `dv/mutants/` | the mutant table (deliberate test bugs, applied to copies only) and the eqy proof of its equivalent row |
| `dv/model/` | Python reference model, encoders and vector generator |
| `dv/tests/cases/` | vector sets written by `dv/model/gen_cases.py` |
| `syn/` | OpenROAD flow configuration, SDC and report script |
| `scripts/` | table generator and the scripts behind the make targets |
| `sw/` | C register header |

## Running

```
make lint elab test
```

This is the test command. `.ci/run` installs the Python packages of
`dv/model/requirements.txt`, runs it and then runs `make formal coverage
mutants`. The tools are Verilator 5.052, slang, Yosys with read_slang,
SymbiYosys, Verible and Python 3.11 with NumPy and py3gpp 0.6.0. `make synth` needs
OpenROAD-flow-scripts in `$FLOW_HOME`.

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation build, slang on the synthesis build, `verible-verilog-format --verify` on the RTL and testbench sources except the generated `rtl/sop_tables_pkg.sv` |
| `make elab` | Yosys `check -assert` for loops and multiple drivers, latch check outside `sop_clock_gate`, slang check for variables never assigned |
| `make test` | model self-checks, six unit testbenches and the top-level tests of `dv/tests.list` |
| `make formal` | SymbiYosys proofs of the selection network (L = 4, 4-bit metrics), the row-pointer ownership (N = 32), the result order of `sop_host` (descriptor queue of four) and the tree-walk length of `sop_scu` (N = 32 and 64) |
| `make coverage` | line and branch coverage of the RTL over the top-level tests and the sop_scu unit test, with the test-plan cover points |
| `make mutants` | the 30 deliberate one-line faults of `dv/mutants/mutants.tsv`, each on a copy, against its test |
| `make synth` | ASAP7 synthesis and slow-corner timing of the full design |
| `make gls` | the `make synth` netlist (synthesized first if missing) with the ASAP7 cell models, on the short noiseless set in Verilator and from an unknown state through reset in Icarus Verilog 13, outside CI |
| `make pnr` | ASAP7 layout of every unit (or of `UNIT=<unit>`) at the WC and BC corners, then the layout report (outside CI) |
| `make accuracy` | block error rate of the fixed-point model against the floating-point model (offline, about 15 minutes on 4 cores) |
| `make tables` | regenerates `rtl/sop_tables_pkg.sv` from py3gpp |

## Physical design

The full design is above 40,000 standard cells, so layout is done unit by
unit. `make pnr` runs the stock OpenROAD flow on ASAP7 for each of sop_scu,
sop_select, sop_crc, sop_pathmem, sop_ratercv, sop_pattern and sop_host as the
top of its own run, from the `syn/config.mk` and `syn/constraint.sdc` that
`make synth` uses, and `UNIT=<unit>` runs one of them. The delays at the pins
between units are given in `doc/design.rst` (layout constraints). Each run
must route every net without a DRC violation and meet setup and hold at
3,125 ps at both corners. `syn/pnr_report.py` prints the figures below from
the flow's reports.

| unit | standard cells | macros | core area (µm²) | WC setup / hold slack (ps) | BC setup / hold slack (ps) | unrouted nets | DRC violations | run time, peak memory |
|---|---|---|---|---|---|---|---|---|
| sop_scu | 19,217 | 20 | 15,039 | +144 / +68 | +282 / +3.6 | 0 | 0 | 64 min, 9.0 GB |
| sop_select | 8,823 | 0 | 2,925 | +192 / +66 | +1,008 / +11 | 0 | 0 | 23 min, 3.3 GB |
| sop_pattern | 5,303 | 1 | 1,997 | +891 / +50 | +1,004 / +16 | 0 | 0 | 23 min, 3.4 GB |
| sop_host | 5,441 | 1 | 2,312 | +743 / +42 | +826 / +3.0 | 0 | 0 | 20 min, 2.5 GB |
| sop_ratercv | 4,336 | 4 | 3,221 | +595 / +62 | +798 / +6.2 | 0 | 0 | 17 min, 2.6 GB |
| sop_pathmem | 4,149 | 2 | 2,690 | +490 / +39 | +695 / +17 | 0 | 0 | 22 min, 2.3 GB |
| sop_crc | 3,756 | 0 | 1,055 | +499 / +65 | +847 / +8.0 | 0 | 0 | 18 min, 1.9 GB |

The figures come from runs of the flow command of `syn/run_pnr.sh`, started
unit by unit with two cores each, and are printed by `syn/pnr_report.py`.
`make pnr` itself has not been run end to end over all seven units in one
call. The targets are no negative slack, no unrouted net and no DRC
violation, and every unit meets them. Standard cells exclude tap and fill
cells and include the buffers that layout adds.

## Reference packages

The constant tables (reliability sequence, sub-block interleaver, CRC
interleaver, CRC24C columns) are generated from py3gpp 0.6.0 by
`scripts/gen_tables.py`. The vector generator encodes repetition cases with
py3gpp (CRC with the RNTI mask, CRC interleaving, polar encoding, rate
matching). py3gpp 0.6.0 has no code-length rule and no puncturing or
shortening, so those cases were encoded offline with sionna-no-rt 2.2.0
(`Polar5GEncoder`), the nearest served package that has them, and the
resulting vectors are committed in `dv/tests/cases/`. CI does not need
sionna or torch.

## Measured results

| figure | result | target | measured by |
|---|---|---|---|
| latency, N = 512, K = 140, last LLR beat to result header | 2,220 to 2,270 cycles (worst at E = 257) | at most 2,400 | `make test` (top_latency) |
| 48 candidates N = 512, K = 140 back to back | 106,425 cycles | at most 120,000 | `make test` (top_throughput) |
| noiseless candidates, every N and mode | 96 of 96 pass with their payload | all | `make test` (top_noiseless) |
| noisy candidates against the fixed-point model | 40 of 40 bit exact | all | `make test` (top_noisy) |
| RTL against the fixed-point model at the two accuracy points | 400 of 400 bit exact (200 frames per point) | 200 frames per point | `make test` (top_accuracy) |
| fixed-point loss at 1% block error rate, K = 40, E = 432 | -0.03 dB (1% at -3.99 dB Es/N0) | within 0.25 dB | `make accuracy` |
| fixed-point loss at 1% block error rate, K = 140, E = 1,728 | 0.05 dB (1% at -5.98 dB Es/N0) | within 0.25 dB | `make accuracy` |
| line and branch coverage of the RTL, after listed exclusions | 99.9% lines (1,473 of 1,474), 99.5% branches (417 of 419) | 90% | `make coverage` |
| standard cells outside macros (28 macros) | 47,818 | under 55,000 | `make synth` |
| worst setup slack, slow corner, before placement | +1,254 ps | not negative | `make synth` |
| synthesized netlist on the short noiseless set (14 candidates, every N and mode) | 14 of 14 pass | all | `make gls` |
| synthesized netlist from an unknown state, control outputs during and for 256 cycles after reset | every output known (265 checks) | every cycle | `make gls` |
| layout of every unit, WC and BC corners, 3,125 ps | no negative setup or hold slack, every net routed, no DRC violation (table below) | the same | `make pnr` |

The per-candidate cycle bound of `doc/interface.rst` is checked on every
decoded candidate by the testbench.

## Known issues

- The accuracy figures come from 1,500 frames per SNR point and a
  straight-line fit, so their spread is a few hundredths of a dB. They hold
  for the testbench demapper, which scales a noiseless QPSK soft bit to 3. A
  scale of 8 loses at least 0.7 dB at K = 140, E = 1,728, because repeated
  soft bits then saturate the 8-bit internal LLRs. Both models show an error
  floor of about 0.1 to 0.5% above the 1% point, because a correct path
  whose own LLR has the wrong sign at a CRC bit is pruned by the CRC-bit rule.
- Mutant m23 of `dv/mutants/mutants.tsv` survives its test and is proved
  equivalent by eqy.
- The ownership proof of `make formal` covers N = 32. Longer codes are checked
  by a random simulation of `sop_scu` with `sop_pathmem`. The tree-walk length
  proof covers N = 32 and 64, and the result-order proof a descriptor queue of
  four entries. Their concurrent assertions check every size in simulation.
  The result-order proof shows that a host whose decode and load stages answer
  at once sends its next result within eight cycles. Progress under any
  longer answer delay is covered by the cycle watchdog of the testbench only.

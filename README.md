# Soursop-SCL

Soursop-SCL is a repository of 5G NR channel-decoding IP blocks for a handset
modem, written in SystemVerilog for ASAP7 at 320 MHz. It holds three blocks,
each with its own top, file list, specification, testbench and register
header, and each usable without the others:

- the polar decoder for downlink control information (`sop_top`, release 1.0),
- the layered LDPC decoder with its HARQ soft-combining buffer
  (`sop_ldpc_top`, not released),
- the control-channel front end, which estimates the PDCCH channel, equalizes
  and soft-demaps into the polar decoder's LLR format (`sop_cfe_top`, in
  development, not released).

They share the house style, the AXI4 port conventions, the LLR port format and
the generic primitives (`sop_fifo`, `sop_ram_1r1w`, `sop_ram_1rw`,
`sop_clock_gate`), and nothing else.

## Polar decoder

The polar decoder is a 5G NR downlink-control polar decoder. It runs CRC-aided
successive-cancellation list decoding with eight paths on mother codes of 32
to 512 bits, recovers the rate from up to 2,048 received soft bits, checks the
RNTI-masked CRC and prunes paths on the distributed CRC bits. It is built for
least area on ASAP7 at 320 MHz, and a handset modem places four instances, one
per aggregated downlink carrier.

It is at release 1.0. Every feature below is built, every target of the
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

### Features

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

### Physical design

The full design is above 40,000 standard cells, so layout is done unit by
unit. `make pnr` runs the stock OpenROAD flow on ASAP7 for each of sop_scu,
sop_select, sop_crc, sop_pathmem, sop_ratercv, sop_pattern and sop_host as the
top of its own run, from the `syn/config.mk` and `syn/constraint.sdc` that
`make synth` uses, and `UNIT=<unit>` runs one of them. The delays at the pins
between units are given in `doc/design.rst` (layout constraints). Each run
must route every net without a DRC violation and meet setup and hold at
3,125 ps at both corners, with `core_clock` on `i_clk` at 3,125 ps and a
minimum and a maximum delay on every other port. `syn/pnr_report.py` checks
these and prints the figures below from the flow's reports.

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
violation, and every unit meets them. The checks of the clock period and of
the port delays were added to `syn/pnr_checks.tcl` after these runs and have
not been run on the polar units. The polar decoder's flow settings did not
change with them. Standard cells exclude tap and fill
cells and include the buffers that layout adds.

### Reference packages

The constant tables (reliability sequence, sub-block interleaver, CRC
interleaver, CRC24C columns) are generated from py3gpp 0.6.0 by
`scripts/gen_tables.py`. The vector generator encodes repetition cases with
py3gpp (CRC with the RNTI mask, CRC interleaving, polar encoding, rate
matching). py3gpp 0.6.0 has no code-length rule and no puncturing or
shortening, so those cases were encoded offline with sionna-no-rt 2.2.0
(`Polar5GEncoder`), the nearest served package that has them, and the
resulting vectors are committed in `dv/tests/cases/`. CI does not need
sionna or torch.

### Measured results

| figure | result | target | measured by |
|---|---|---|---|
| latency, N = 512, K = 140, last LLR beat to result header | 2,220 to 2,270 cycles (worst at E = 257) | at most 2,400 | `make test` (top_latency) |
| 48 candidates N = 512, K = 140 back to back, from the first descriptor's acceptance to the last result beat | 106,425 cycles | at most 120,000 | `make test` (top_throughput) |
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

### Known issues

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
## LDPC decoder

The LDPC decoder decodes 5G NR LDPC code blocks of base graphs 1 and 2 for
every lifting size from 2 to 384 by layered normalized min-sum, one edge of
384 lanes a cycle with up to three layers in flight, and keeps the soft bits
of every code block in an on-chip HARQ buffer of 8,192 words of 32 values, so
that a retransmission is combined with what was received before. It is not
released: it misses its area target, `make pnr BLOCK=ldpc` fails because
three of its eight unit layouts miss hold, and its netlist
simulation covers only the LANES = 64 build (known issues below).

```
 job AXIS ─► sop_ldpc_host: queue (16), check, setup, sequencer ─► result formatter ─► result AXIS
 AXI-Lite ◄► sop_ldpc_host registers, o_irq      │                        ▲ header, payload
                                                 ▼                        │
 LLR AXIS ─► sop_ldpc_ratercv ─► sop_ldpc_harq (HARQ buffer, combine)     │
             (transposition,      │ 32 values a cycle                     │
              row runs)           ▼                                       │
             sop_ldpc_graph ─► sop_ldpc_core (APP memory, rotation,       │
             (edges, shift        │ ▲  scoreboard, stop rule, readout)    │
              mod Z)              ▼ │                                     │
                       sop_ldpc_shift ─► sop_ldpc_lanes (384 lanes)       │
                                                                          │
                       sop_ldpc_output (packing, CRC, two buffers) ───────┘
```

### Features

- AXI4-Lite register port, 64-bit job, LLR and result streams, one interrupt,
  the polar decoder's port set.
- Base graphs 1 and 2, every lifting size Z up to the lane count (384), CB
  sizes up to 8,448 bits with fillers, CRC16, CRC24A, CRC24B or none, QPSK to
  256QAM bit deinterleaving, every redundancy version and limited-buffer rate
  matching (NCB below N).
- HARQ buffer of 8,192 words in two banks of single-port macros, new data or
  combining with saturation to [−31, 31] in a stated order, first-touch bits
  and zero fill for new data, and region-overlap ordering between a combine
  and an earlier load.
- Layered normalized min-sum (scale 3/4, 8-bit APP values, 6-bit message
  magnitudes), decoded layer count and iteration limit per CB, early stop on
  the parity checks and stable hard decisions.
- One result per descriptor in descriptor order, with the payload of pass and
  fail results, and bad-descriptor and length-error results.

The ports, registers, formats and rules are in `doc/ldpc/interface.rst`, the
microarchitecture in `doc/ldpc/design.rst` and the design-review table in
`doc/ldpc/design_review.rst`. Software sees the registers through
`sw/sop_ldpc_regs.h`.

### Physical design

The block is above 40,000 standard cells, so layout is done unit by unit, as
for the polar decoder. `make pnr BLOCK=ldpc` runs the stock OpenROAD flow on
ASAP7 for each of sop_ldpc_harq, sop_ldpc_core, sop_ldpc_ratercv,
sop_ldpc_graph, sop_ldpc_output and sop_ldpc_host at LANES = 384, and for the
shift network at LANES = 96 and the lanes at LANES = 32, each as the top of
its own run, from the `syn/config.mk` and `syn/constraint.sdc` that
`make synth` uses. `LDPC_UNIT=<unit>` or `LDPC_UNIT=<unit>:<lanes>` runs one
of them. The shift network and the lanes are built of one slice a lane, so
the reduced builds lay out the same slice, select and record paths as the
full ones. At LANES = 384 they would be about 44,000 and 135,000 cells, which
do not fit a layout run on this machine. Each run must route every net
without a DRC violation and meet setup and hold at 3,125 ps at both corners,
with `core_clock` on `i_clk` at 3,125 ps and a minimum and a maximum delay on
every other port. `syn/pnr_report.py` checks these from the flow's reports
and prints the figures below. The floorplans of the HARQ unit and the core
are fixed by hand (`doc/ldpc/design.rst`, section Layout).

| unit | standard cells | macros | core area (µm²) | WC setup / hold slack (ps) | BC setup / hold slack (ps) | unrouted nets | DRC violations | run time, peak memory |
|---|---|---|---|---|---|---|---|---|
| sop_ldpc_ratercv | 10,414 | 1 | 3,480 | +727 / +60 | +822 / +25 | 0 | 0 | 63 min, 4.0 GB |
| sop_ldpc_graph | 7,979 | 0 | 1,987 | +781 / +100 | +1,271 / +22 | 0 | 0 | 137 min, 2.8 GB |
| sop_ldpc_output | 5,929 | 2 | 4,789 | +824 / +92 | +1,246 / +23 | 0 | 0 | 58 min, 2.6 GB |
| sop_ldpc_host | 7,945 | 1 | 2,662 | +653 / +37 | +778 / +16 | 0 | 0 | 107 min, 2.6 GB |
| sop_ldpc_shift:96 | 11,876 | 0 | 4,002 | +397 / +24 | +1,078 / +2.0 | 0 | 0 | 129 min, 5.3 GB |
| sop_ldpc_harq | 13,321 | 21 | 105,821 | +642 / +17 | +760 / −4.2 | 0 | 0 | 105 min, 10.2 GB |
| sop_ldpc_lanes:32 | 19,391 | 11 | 19,350 | +45 / +16 | +880 / −1.7 | 0 | 0 | 86 min, 8.4 GB |
| sop_ldpc_core | misses hold, not routed (known issues) | | | | | | | |

The figures come from runs of the flow command of `syn/run_pnr.sh`, one or
more units at a time on eight shared cores, and are printed by
`syn/pnr_report.py`. The run times therefore overstate a run alone. On the
host, output, graph and shift-network layouts the clock and port-delay checks
were run after the flow had ended, by loading the final database with
`syn/pnr_checks.tcl` as the flow's final report step does. These five units
meet every target. The HARQ unit and the lanes miss hold at BC by a few ps,
and the core misses hold and has not been routed (known issues), so
`make pnr BLOCK=ldpc` fails.
Standard cells exclude tap and fill cells and include the buffers that layout
adds.

### Reference packages

The base graphs with their shift values per set, the lifting sizes and the CRC
polynomials are generated from py3gpp 0.6.0 by `scripts/gen_ldpc_tables.py`.
The vector generator encodes with py3gpp (`nrCRCEncode`, `nrLDPCEncode`,
`nrRateMatchLDPC`). py3gpp 0.6.0 has three gaps, which the generator works
around and says so:

- `nrLDPCEncode` picks the set index of base graph 2 by a search that misses
  the set containing Z for K up to 640 (and fails outright with its default
  algorithm), so those code blocks are encoded with the same module's own
  base-graph loader and encoder on the set that contains Z.
- `nrRateMatchLDPC` always uses NCB = N, so code blocks with NCB below N are
  rate matched by the project's model, which is checked against py3gpp at
  NCB = N.
- `nrSymbolDemodulate` has no 64QAM or 256QAM, so the testbench demapper is an
  exact max-log demapper of py3gpp's `nrSymbolModulate` constellations,
  checked against py3gpp where py3gpp has one.

### Measured results

| figure | result | target | measured by |
|---|---|---|---|
| T1: 16 CBs of BG1, Z = 384, KP = 8,448, QPSK, E = 25,344, 46 layers, 8 iterations without early stop, from the first descriptor's first beat accepted to the last result beat | 73,369 cycles (589 Mbit/s of CB bits) | at most 86,500 cycles (500 Mbit/s) | `make test` (ldpc_t1) |
| T2: 16 CBs of the same code, 256QAM, E = 9,392, 5 layers, 8 iterations without early stop, from the first descriptor's first beat accepted to the last result beat | 24,192 cycles (1.79 Gbit/s) | at most 28,800 cycles (1.5 Gbit/s) | `make test` (ldpc_t2) |
| latency of one T1 CB on an idle decoder, last LLR beat to result header | 4,392 cycles | at most 5,000 | `make test` (ldpc_latency) |
| noiseless py3gpp CBs at LANES = 384 (both base graphs, every set index at its smallest and largest Z, Z = 2 and 384, fillers, every QM and RV, E below and above NCB, NCB below N, 4 and all layers) | 42 of 42 pass with their payload | all | `make test` (ldpc_noiseless) |
| the same kind of set with Z up to 64 at LANES = 64 | 42 of 42 pass with their payload | all | `make test` (ldpc_noiseless_small) |
| noisy CBs, HARQ sequences (RV 0, 2, 3, 1 combined, new data over old regions), overlapping regions, BG2 after BG1 | 82 CBs bit exact with the model in status, iterations and payload, HARQ regions equal at every sync point | all | `make test` (ldpc_noisy, ldpc_harq, ldpc_overlap, ldpc_bg_switch) |
| random CBs drawn from a seed at LANES = 64 (both base graphs, Z from 2 to 64, every CRC and QM, NCB below N, every RV, HARQ processes over several transmissions, overlapping regions, rejected descriptors, iteration limits from 1 to 63, random gaps and backpressure) | 3 fixed seeds bit exact with the model (random_3, _4, _6), and 320 more seeds (200 to 219 and 300 to 599) run once by `dv/ldpc/run_random.sh`, outside CI | all | `make test` (ldpc_random_3, _4, _6) |
| random CBs drawn the same way at LANES = 384 (Z up to 384), with random gaps and backpressure | seed 321 bit exact (54 CBs, 7 at Z = 384), and 130 more seeds (300 to 429) run once by `dv/ldpc/run_random.sh <build> 300 130 384`, outside CI | all | `make test` (ldpc_random384_321) |
| CBs with KP at most Z (both base graphs, Z from 2 to 64, every CRC at its smallest KP and at KP = Z, fillers, NCB below N, RV 0 then RV 2 combined) | 15 of 15 bit exact with the model | all | `make test` (ldpc_kp_small) |
| CYCLES field of a CB held behind a stalled result port past 65,535 cycles, at LANES = 64 and 384 | 65,535, checked exactly at both lane counts (the first CB gives 167 within its bound) | saturation at 65,535 | `make test` (ldpc_cycles_saturate, ldpc_cycles_saturate_384) |
| two CBs behind a stalled result port, the first CB's two payload beats filling the output queue | the second header waits for room in 64 of 64 cycles, both CBs bit exact after the release | the header push waits for room | `make test` (ldpc_queue_full) |
| LANES = 384 with job and LLR gaps, result backpressure and resets in mid traffic (Z from 2 to 384, KP at most Z at Z = 384) | 8 CBs bit exact under gaps and backpressure around a reset during the first CB's decode, and the four reset rounds of ldpc_reset at LANES = 384 | all | `make test` (ldpc_reset_backpressure_384, ldpc_reset_384) |
| LANES = 64 synthesized netlist with the cell and macro models, every LANES = 64 top-level test | 14 of 14 pass with the same check counts as the RTL | all | `make gls BLOCK=ldpc` |
| LANES = 64 synthesized netlist from an unknown state, control outputs during and for 256 cycles after reset, no ready or valid high in reset | every output known (273 checks) | every cycle | `make gls BLOCK=ldpc` |
| RTL against the fixed-point model at A1, A2 and A3 | 200 frames per point bit exact (A3: 400 CBs, RV 0 then RV 2 combined) | 200 frames per point | `make test` (ldpc_accuracy_a1, _a2, _a3) |
| fixed-point loss at 1% block error rate, A1 (BG1, Z = 384, QPSK, E = 25,344) | −0.10 dB (1% at −0.12 dB Es/N0) | within 0.25 dB | `make accuracy BLOCK=ldpc` |
| fixed-point loss at 1% block error rate, A2 (BG2, Z = 104, KP = 1,040, 16QAM, E = 2,080) | 0.10 dB (1% at 7.70 dB Es/N0) | within 0.25 dB | `make accuracy BLOCK=ldpc` |
| fixed-point loss at 1% block error rate, A3 (A1's code, 256QAM, E = 9,392, RV 0 and RV 2 combined) | 0.06 dB (1% at 15.25 dB Es/N0) | within 0.25 dB | `make accuracy BLOCK=ldpc` |
| mutants of `dv/ldpc/mutants/mutants.tsv` | 26 of 30 killed, 2 proved equivalent, 2 waived | every row killed or proved, at most 2 waived | `make mutants BLOCK=ldpc` |
| line and branch coverage of rtl/ldpc and the shared primitives at LANES = 64, after listed exclusions | 100% lines (1,763), 100% branches (610), every cover point hit | 90% | `make coverage BLOCK=ldpc` |
| standard cells outside macros at LANES = 64 (52 macros), whole block | 70,210 | (the target is set at LANES = 384) | `make synth BLOCK=ldpc SOP_LDPC_LANES=64` |
| worst setup slack, slow corner, before placement, LANES = 64 | +917 ps | not negative | `make synth BLOCK=ldpc SOP_LDPC_LANES=64` |
| standard cells outside macros at LANES = 384 (174 macros), whole block | 224,941 (missed after two attempts; the first gave 247,128) | under 165,000 | `make synth BLOCK=ldpc` |
| worst setup slack, slow corner, before placement, LANES = 384 | +391 ps | not negative | `make synth BLOCK=ldpc` |

The cycle bound of `doc/ldpc/interface.rst` is checked on every decoded CB of
every top-level test. The accuracy figures come from
`dv/ldpc/model/ACCURACY.txt` (6 x 960 frames per SNR point at A1 and A3,
6 x 2,880 at A2, a log-linear fit around 1%), with the testbench demapper
scaling the max-log LLR by 3 for QPSK and 5 for 16QAM and 256QAM before
rounding to 6 bits.

### Known issues

- Area: the block misses its target of under 165,000 standard cells outside
  macros at LANES = 384 after two attempts. The best figure is 224,941 cells
  from `make synth BLOCK=ldpc` (the first attempt gave 247,128). Every unit
  but the shift network is over its budget, most of all the lanes (135,165
  against 87,000, about 352 cells a lane with 81 flops) and the rate recovery
  and HARQ unit (18,006 against 6,000). The lane budget of about 226 cells
  does not hold a lane's four 18-bit record sets and two adders in this flow.
  The table is in `doc/ldpc/design.rst`, section Area. The shift
  network (43,951) has few buffers on its select nets in synthesis because
  every 32-lane group has its own select flops, and layout will add some.
  The synthesis maps every lane's kept blocks one by one and takes about 80
  minutes.
- Layout: `make pnr BLOCK=ldpc` fails, because three of its eight units do
  not yet meet the layout targets (Physical design).
  - `sop_ldpc_core` misses hold. Its hand floorplan (48 APP tiles in four
    rows of pairs around pin channels, the hard-decision and loader pins on
    one stretch of edge each) lets clock-tree synthesis finish, where the
    macro placer's floorplan stopped it at the hold-buffer limit. Hold repair
    in clock-tree synthesis leaves 93 endpoints failing (-28 ps at BC) after
    3,157 buffers. Repair after global routing ends at +0.015 ps by its own
    estimate after 2,716 more, but the step's timing report then gives
    -8.5 ps at BC (`load_data_r` into an APP tile), with +572 ps setup. The
    macro clock still arrives about 100 ps after the register tree, because
    the clock gates sit in the macro tree and the tree's root wire is longer
    than clock-tree synthesis estimates. Its detailed routing was stopped by
    the machine's memory limit at 12.7 GB, with other layouts running, so it
    has no routed figure.
  - `sop_ldpc_lanes:32` missed hold at BC by 1.7 ps into the record memory's
    write enable (setup +45 ps) with a hold margin of 20 ps. The margin is now
    50 ps. With it the run reached +21 ps setup and +23 ps hold after global
    routing, and its detailed routing has not been run.
  - `sop_ldpc_harq` misses hold at BC by 4.2 ps, from a combine pipeline
    register into a bank's write data. With its hand floorplan every net is
    routed with no DRC violation and setup holds at both corners (+642 ps WC,
    +760 ps BC), where the macro placer's floorplan stopped clock-tree
    synthesis at the hold-buffer limit with -1,240 ps. Its hold margin of
    20 ps left +19.5 ps after global routing, and routing took about 24 ps of
    it. A larger margin has not been tried.
- Netlist simulation (`make gls BLOCK=ldpc`) runs on the LANES = 64
  synthesis netlist with zero-delay cells only, not on the LANES = 384 netlist
  nor on a routed one, and the Verilator runs start from random two-state
  values (only the Icarus reset check starts from unknown values). It shares
  the build folder's one LDPC netlist with `make synth BLOCK=ldpc`, so after a
  LANES = 384 synthesis it stops and asks for the LANES = 64 one.
- The netlist figure of 14 LANES = 64 tests predates ldpc_queue_full, which
  has not been run on the netlist. On the netlist it checks the results only,
  because it cannot look into the output queue there.
- Of the 30 rows of `dv/ldpc/mutants/mutants.tsv`, 26 are killed by their
  tests and none survives unresolved. m13 is proved equivalent by eqy at
  LANES = 32 only (at 384 the proof had not finished after 15 minutes). m21
  is proved equivalent by a SymbiYosys miter of the original and the mutated
  lane (`dv/ldpc/mutants/m21.sby`), not by eqy or mcy, because the two lanes
  differ in a stored index that only ties make equal. m01 and m27 are waived
  with their reasons in the table.
- The result-order proof of `make formal BLOCK=ldpc` covers a descriptor
  queue of four slots (16 in the design) and shows one result per descriptor
  in descriptor order, not that a result ever leaves. The sequencer's
  region-overlap rule is proved by k-induction. The HARQ unit's region,
  first-touch and zero-fill checks are bounded at 9 clock cycles, at a buffer
  of 16 words and LANES = 32, which reaches one new-data combine beside a
  load but not a second combine.
- The core's scoreboard check is bounded at 14 clock cycles at
  LANES = 32, which covers the first write-backs of a decode but not a BG1
  layer of degree 19 with three layers in flight. abc pdr ran for 25 minutes
  on it without closing, no k-induction invariant has been written, and each
  step past 28 costs minutes. It covers neither the stop rule nor the readout
  data. Every property of these checks is also a concurrent assertion in a
  Verilator run.
- Combining runs below eight soft bits a cycle for Z below 16 (2.1 at Z = 2,
  6.5 to 6.6 at Z = 8, measured by the combine unit test) and at about half
  that rate while the CB ahead loads, as the specification allows.
- The job port never stalls between the two beats of a descriptor, because
  the host takes a first beat only when a queue slot is free. The testbench
  therefore has no cover point for that stall, which the specification
  allows.
- No test checks a CYCLES value against the load start, which the ports do
  not show.
- No test checks the combine length of the specification's Cycle bound
  section. The figure was derived from the design and measured by a
  testbench monitor that is not committed, on the 27 top-level tests and on
  sweeps of Z, QM, E, NCB and MODE (about 58,000 CBs): the largest was 430
  cycles against 477 at Z = 2 and QM = 8, and 490 against 663 at Z = 384.
- The accuracy run was made on a loaded machine in about 23 minutes, and the
  demapper scale of 64QAM was not measured.

## Control-channel front end

The control-channel front end turns the received resource elements of one
PDCCH control-resource set (CORESET), from one or two receive antennas, into
the soft bits of every candidate of a blind search. For each candidate it
estimates the channel from the PDCCH DMRS, combines the antennas, soft-demaps
QPSK, removes the PDCCH scrambling and sends E = 108 AL soft bits in the
polar decoder's LLR packet format, with a descriptor in the polar decoder's
job format, so that its two outputs can be wired straight to `sop_top`. It is
in development and not released: it misses its area target, its
netlist-simulation target is not built and its layout has not finished
(known issues below).

```
 job AXIS ─► sop_cfe_host: CORESET queue (2), candidate queue (16), setup, ──► job-out queue (4) ─► job out AXIS
 AXI-Lite ◄► registers, o_irq      │ load jobs        │ candidates              ▲ start
                                   ▼                  ▼                         │
 RE AXIS ──► sop_cfe_load ──► sop_cfe_buffer    sop_cfe_est ◄─► sop_cfe_map     │
             (sop_cfe_prbs,   (two CORESET      │ estimate memory   │ RB walk   │
              LS estimates,    buffers, states,  ▼                   ▼           │
              REG power)       counts) ──────► sop_cfe_eq (sop_cfe_prbs) ──────┴─► LLR out AXIS
```

### Features

- AXI4-Lite register port, a 64-bit job input carrying CORESET and candidate
  descriptors in one ordered stream, a 64-bit RE input (one subcarrier of both
  antennas a beat), the polar decoder's job and LLR formats on the outputs,
  one interrupt.
- CORESETs of 1 to 3 symbols from a 45-bit bitmap of 6-RB groups, up to 432
  REGs, interleaved (L = 2, 3 or 6, R = 2, 3 or 6, shift 0 to 274) and
  non-interleaved mapping, DMRS referenced to common RB 0 or to the CORESET's
  first RB, slots 0 to 159, aggregation levels 1 to 16, one or two antennas.
- The Gold sequence loaded straight onto bit 1,600 and stepped 64 bits a
  cycle, a look-ahead that prepares the next 6-RB group's DMRS bits while the
  current group streams, and one RE beat a cycle on the RE port.
- LS estimates at every pilot, per-REG pilot power summed as the REs arrive,
  per-bundle averaging over the symbols and (1, 2, 1)/4 smoothing, linear
  interpolation, maximum-ratio combining, a gain from the mean pilot power by
  a reciprocal table, 6-bit soft bits and descrambling.
- Two CORESET buffers, candidates counted against their CORESET while it waits
  for a buffer, three candidate stages (estimate, equalize, job-out queue),
  and exactly one job-out descriptor per candidate in order, with E = 0 for
  every failed candidate.
- Six error kinds with counters, sticky status bits, an interrupt enable each
  and capture of the first error.

The ports, descriptor formats, processing steps, registers and rules are in
`doc/cfe/interface.rst`, the microarchitecture in `doc/cfe/design.rst` and
the design-review table in `doc/cfe/design_review.rst`. Software sees the
registers through `sw/sop_cfe_regs.h`.

### Physical design

The block has 37,363 standard cells in `make synth BLOCK=cfe`, below the
40,000 at which the requirements allow unit-by-unit layout, so
`make pnr BLOCK=cfe` lays it out whole: the stock OpenROAD flow on ASAP7 with
`sop_cfe_top` as the top, from the `syn/config.mk` and `syn/constraint.sdc`
that `make synth` uses. Every port is a chip pin, timed from the clock at
`i_clk` with 600 ps maximum and 50 ps minimum input and output delays. The run
must route every net without a DRC violation and meet setup and hold at
3,125 ps at both corners, with `core_clock` on `i_clk` at 3,125 ps and a
minimum and a maximum delay on every other port, which `syn/pnr_report.py`
checks from the flow's reports. The floorplan is fixed by hand
(`doc/cfe/design.rst`, section Layout).

With that floorplan the run meets setup and hold after global routing
(+369 ps setup at WC, +0.01 ps hold at BC, no overflow). Its detailed routing
has not been completed, so the block has no routed figure yet and
`make pnr BLOCK=cfe` fails (known issues).

### Reference packages

The Gold sequence is checked against py3gpp 0.6.0's `nrPRBS` in the
generator's unit test, and the model uses `nrPRBS` and `nrSymbolModulate`.
py3gpp has no PDCCH DMRS, scrambling initialisation or CCE-to-REG mapping, so
the model and the independent PDCCH encoder in `dv/cfe/model` implement them
from TS 38.211 (sections 5.2.1, 7.3.2.2, 7.3.2.3, 7.3.2.5 and 7.4.1.3), and
the TDL-C taps come from TR 38.901 (Table 7.7.2-3). The encoder takes the
polar code bits from py3gpp for repetition and from the polar decoder's own
table-based encoder otherwise, because py3gpp has no puncturing or
shortening.

### Measured results

| figure | result | target | measured by |
|---|---|---|---|
| F1: 32 AL-16 candidates from one loaded CORESET (2 antennas, 3 symbols, 96 RBs, interleaved, L = 6, R = 2), from the first candidate descriptor beat accepted to the last soft-bit beat | 27,789 cycles | at most 32,000 | `make test` (cfe_f1) |
| F2: 44 AL-1 candidates from the same CORESET, from the first candidate descriptor beat accepted to the last soft-bit beat | 2,420 cycles | at most 3,520 | `make test` (cfe_f2) |
| F3: one AL-16 candidate on an idle block with its CORESET loaded, 1 and 3 symbols, from the candidate descriptor's first beat accepted to its last soft-bit beat | 1,005 cycles each | at most 1,100 | `make test` (cfe_f3) |
| F4: last RE beat to the first LLR beat of a queued candidate, 1 and 3 symbols | 94 cycles each | at most 200 | `make test` (cfe_f4) |
| F5: CORESET setup before the first RE beat, and stalls inside a packet, on CORESETs far from common RB 0 with bitmap gaps and 1 to 3 symbols | 33 and 37 cycles, 0 stalls | at most 200, then one beat a cycle | `make test` (cfe_f5) |
| RTL against the fixed-point model (every job-out descriptor, LLR beat and register): every mapping, L, R and duration, bitmap gaps, CORESET 0, shifts 0 and 274, one antenna, saturation, every error kind, gaps and backpressure, register rules, resets alone, in mid-load, in mid-output and at 400 points while candidates are mapped and estimated | 15 top-level tests bit exact | all | `make test` (cfe_basic to cfe_reset_candidates) |
| RTL against the fixed-point model at P1 and P2 | 200 frames per point bit exact | 200 frames per point | `make test` (cfe_accuracy_p1, _p2) |
| noiseless candidates of every AL and mapping through `sop_top`, a wrong RNTI, failed candidates, and resets of both blocks in mid-packet | 17 of 17 results as expected and in order: 14 noiseless candidates decoded with their payload and a pass, the wrong RNTI stopped early, 2 failed candidates gave bad-descriptor results | all | `make test` (cfe_system, cfe_system_reset) |
| cycle bound of `doc/cfe/interface.rst` on every candidate of the runs with ready outputs | worst 15,567 cycles | at most 16,960 | `make test` |
| Gold sequence against py3gpp `nrPRBS` at 64 and 8 bits a step | 1,709 checks | all | `make test` (cfe_unit_prbs) |
| mapper against the model's CCE-to-REG mapping, every legal geometry at small sizes and every candidate position | 43,015 checks | all | `make test` (cfe_unit_map) |
| standard cells outside macros (25 macros), whole block | 37,363 (missed after two attempts; the first gave 41,423) | under 35,000 | `make synth BLOCK=cfe` |
| worst setup slack, slow corner, before placement | +666 ps | not negative | `make synth BLOCK=cfe` |
| fixed-point loss at 1% block error rate against the floating-point model of the same estimator, P1 (AL 8, K = 40, E = 864, 2 antennas, 2-symbol CORESET of 48 RBs, interleaved L = 6, R = 2, AWGN) | 0.07 dB (1% at -6.54 dB Es/N0) | at most 0.2 dB | `make accuracy BLOCK=cfe` |
| the same at P2 (AL 4, K = 60, E = 432, 2 antennas, 1-symbol CORESET of 96 RBs, interleaved L = 2, R = 3, TDL-C 300 ns, one fading draw per frame) | 0.01 dB (1% at 1.50 dB Es/N0) | at most 0.2 dB | `make accuracy BLOCK=cfe` |
| loss of the floating-point estimator against perfect channel knowledge, P1 and P2 | 1.79 dB and 3.92 dB | none (reported) | `make accuracy BLOCK=cfe` |
| mutants of `dv/cfe/mutants/mutants.tsv` | 28 of 30 killed, 2 waived as equivalent | every row killed or proved, at most 2 waived | `make mutants BLOCK=cfe` |
| line and branch coverage of rtl/cfe and the shared primitives over the 22 top-level tests, after listed exclusions | 100% lines (1,571), 100% branches (472) | 90% | `make coverage BLOCK=cfe` |

The accuracy figures come from `dv/cfe/model/ACCURACY.txt` (600 frames per
Es/N0 point, a fit around 1%, G = 6144, which is the reset value of GAIN and
was chosen by the same run). Every soft bit goes through the polar decoder's
fixed-point model. The cycle bound of `doc/cfe/interface.rst` is checked on
every candidate of every top-level run whose outputs are always ready.

### Known issues

- Area: the block misses its target of under 35,000 standard cells outside
  macros after two attempts. The best figure is 37,363 cells from
  `make synth BLOCK=cfe` (the first attempt gave 41,423). The equalizer
  (14,001 against a budget of 9,500) is the unit over its budget, mostly in
  its six combining multiplies and two 25 x 12 gain multiplies, and the nets
  between units carry about 1,700 cells of buffers. The table is in
  `doc/cfe/design.rst`, section Area.
- Layout: `make pnr BLOCK=cfe` fails, because the block's layout has not
  been completed. With its hand floorplan it meets setup and hold after global
  routing (+369 ps setup at WC, +0.01 ps hold at BC, after 5,425 hold buffers
  in clock-tree synthesis and 195 after global routing), where the flow's own
  floorplan left -167 ps setup after global routing. Its detailed routing ran
  beside three other layouts and had not finished, so the routed DRC count
  and slack are not known.
- `make gls` is not built for the front end and fails with a message.
  `make coverage` leaves out the two system tests, whose second
  build would double its time. `make formal` proves buffer ownership in
  `sop_cfe_buffer` alone, by k-induction at depth 4 under the host's rules as
  assumptions, with the memories cut. No proof covers one job-out descriptor
  per candidate in order or the cycle bound; both are checked by assertions
  and the testbench in every simulation.
- A CORESET descriptor waits while a buffer still holds the CORESET accepted
  eight descriptors earlier, because CORESET numbers are three bits. This
  stalls the job input only when seven later CORESETs pass while one buffer
  stays held.
- The model is transaction-level. It predicts ERR_CAPTURE only where the
  order of the errors follows from the ordering rules, and the vector
  generator refuses a case where it does not.
- The search tool gave the text of TS 38.211 section 5.2.1 and the REG
  numbering and interleaver of section 7.3.2.2, but not that of sections
  7.4.1.3 (the DMRS c_init and its reference RB) and 7.3.2.3 (the scrambling
  c_init). Those two follow the specification's own statement, which
  third-party implementations found with the search tool agree with; they
  were not checked against the standard's text.
- The polar code bits of punctured and shortened candidates (AL 1, 2 and 4)
  come from the polar decoder's own table-based encoder, because py3gpp has
  none, so those cases are not independent of the polar decoder's model.
- The TDL-C channel is static within a frame, with independent antennas and
  no Doppler, and the perfect-channel figures rest on few errors.
- Two mutants, m15 and m26, are waived as equivalent, with their reasons in
  the table.

## Layout

| folder | contents |
|---|---|
| `rtl/` | polar decoder RTL, `sop_top.f` file list, and the shared primitives |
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
| `sw/` | C register headers |
| `rtl/ldpc/` | LDPC decoder RTL, `sop_ldpc_top.f` file list, generated `sop_ldpc_tables_pkg.sv` |
| `dv/ldpc/tb/` | LDPC top-level testbench (bus-functional models, scoreboard, watchdog, cycle bound) |
| `dv/ldpc/unit/` | LDPC unit testbenches of the shift network, lanes, core, graph, output, rate recovery with the HARQ unit, and host |
| `dv/ldpc/model/` | LDPC reference model, floating-point model, py3gpp encoder, demapper, vector generator, random case generator and accuracy run |
| `dv/ldpc/tests/cases/` | LDPC case definitions, turned into vectors at test time (the `random_*` cases are written by `dv/ldpc/model/gen_random.py`, and `dv/ldpc/run_random.sh` runs a sweep of further seeds at the lane count of its fourth argument, 64 by default) |
| `dv/ldpc/gls/` | LDPC macro models, HARQ word reader and reset testbench for netlist simulation |
| `dv/ldpc/formal/` | LDPC SymbiYosys checks |
| `dv/ldpc/coverage/` | LDPC coverage exclusions, each with its reason |
| `dv/ldpc/mutants/` | the LDPC mutant table (deliberate test bugs, applied to copies only) and the proofs of its two equivalent rows |
| `doc/ldpc/` | LDPC specification, design manual and design-review table |
| `rtl/cfe/` | front-end RTL and `sop_cfe_top.f` file list |
| `dv/cfe/tb/` | front-end top-level testbench (bus-functional models, scoreboard, watchdog, cycle bound) and the system testbench chained to `sop_top` |
| `dv/cfe/unit/` | unit testbenches of the Gold sequence generator and the mapper |
| `dv/cfe/model/` | front-end reference model (fixed and floating point), independent PDCCH encoder with AWGN and TDL-C channels, vector generator and accuracy run |
| `dv/cfe/tests/cases/` | front-end case definitions, turned into vectors at test time |
| `dv/cfe/formal/` | front-end SymbiYosys proof of buffer ownership |
| `dv/cfe/coverage/` | front-end coverage exclusions, each with its reason |
| `dv/cfe/mutants/` | the front end's mutant table (deliberate test bugs, applied to copies only) |
| `doc/cfe/` | front-end specification, design manual and design-review table |

## Running

```
make lint elab test
```

This is the test command. Every target runs all three blocks, and
`BLOCK=polar`, `BLOCK=ldpc` or `BLOCK=cfe` runs one of them
(`make test BLOCK=ldpc`). `.ci/run` installs the Python packages of
`dv/model/requirements.txt`, `dv/ldpc/model/requirements.txt` and
`dv/cfe/model/requirements.txt` and Debian's ccache, runs the test command,
then `make formal coverage mutants` for all three blocks. The tools are Verilator 5.052,
slang, Yosys with read_slang, SymbiYosys, Verible and Python 3.11 with NumPy
and py3gpp 0.6.0. Where ccache is installed, every Verilator build compiles
through it, with its cache in the build folder. `make synth` needs OpenROAD-flow-scripts in `$FLOW_HOME`.
`JOBS` sets how many LDPC test entries run at once (4 by default, `.ci/run`
uses every core).

| target | polar decoder | LDPC decoder | front end |
|---|---|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation build, slang on the synthesis build, `verible-verilog-format --verify` on the RTL and testbench sources except the generated `rtl/sop_tables_pkg.sv` | the same at LANES = 384 and 64, except the generated `rtl/ldpc/sop_ldpc_tables_pkg.sv` | the same on `sop_cfe_top` and its testbench |
| `make elab` | Yosys `check -assert` for loops and multiple drivers, latch check outside `sop_clock_gate`, slang check for variables never assigned | the same on `sop_ldpc_top` | the same on `sop_cfe_top` |
| `make test` | model self-checks, six unit testbenches and the top-level tests of `dv/tests.list` | model self-checks, seven unit testbenches and the top-level tests of `dv/ldpc/tests.list`, in parallel | model self-checks, two unit testbenches and the top-level and system tests of `dv/cfe/tests.list`, in parallel |
| `make formal` | SymbiYosys proofs of the selection network (L = 4, 4-bit metrics), the row-pointer ownership (N = 32), the result order of `sop_host` (descriptor queue of four) and the tree-walk length of `sop_scu` (N = 32 and 64) | SymbiYosys k-induction proofs of the result order of `sop_ldpc_host` (descriptor queue of four) and of the sequencer's region-overlap rule, bounded checks of the core's scoreboard, layer slots and write-back order (LANES = 32, 14 cycles) and of the HARQ unit's region, first-touch and zero-fill rules (16 words, LANES = 32, 9 cycles) with their cover runs, and the same properties as concurrent assertions in Verilator runs of 200,000 to 400,000 cycles | SymbiYosys k-induction proof of buffer ownership in `sop_cfe_buffer` (two buffers, memories cut, 4 cycles) with its cover run, and the same properties as concurrent assertions in a Verilator run of 200,000 cycles |
| `make coverage` | line and branch coverage of the RTL over the top-level tests and the sop_scu unit test, with the test-plan cover points | line and branch coverage of `rtl/ldpc` and the shared primitives over the 64-lane top-level tests and the host and output unit tests, with the test-plan cover points | line and branch coverage of `rtl/cfe` and the shared primitives over the top-level tests of `dv/cfe/tests.list`, without the two system tests |
| `make mutants` | the 30 deliberate one-line faults of `dv/mutants/mutants.tsv`, each on a copy, against its test | the same for `dv/ldpc/mutants/mutants.tsv`, each against its unit test | the same for `dv/cfe/mutants/mutants.tsv`, against unit and top-level tests |
| `make synth` | ASAP7 synthesis and slow-corner timing of the full design | the same for `sop_ldpc_top` at LANES = 384, with every unit beside its budget | the same for `sop_cfe_top`, with every unit beside its budget |
| `make gls` | the `make synth` netlist (synthesized first if missing) with the ASAP7 cell models, on the short noiseless set in Verilator and from an unknown state through reset in Icarus Verilog 13, outside CI | the LANES = 64 `make synth` netlist (synthesized first if missing) with the cell and macro models, on every LANES = 64 top-level test of `dv/ldpc/tests.list` in Verilator and from an unknown state through reset in Icarus Verilog 13, outside CI | not built, fails with a message |
| `make pnr` | ASAP7 layout of every unit (or of `UNIT=<unit>`) at the WC and BC corners, then the layout report (outside CI) | the same for every LDPC unit (or `LDPC_UNIT=<unit>` or `<unit>:<lanes>`), the shift network at LANES = 96 and the lanes at LANES = 32 | the same for the whole block |
| `make accuracy` | block error rate of the fixed-point model against the floating-point model (offline, about 15 minutes on 4 cores) | the same at A1, A2 and A3 (offline, about 25 minutes on 3 cores of a loaded machine) | block error rate of the fixed-point model against the floating-point model of the same estimator and against perfect channel knowledge, through the polar decoder's fixed-point model, at P1 and P2 (offline, about 50 minutes on 2 cores of a loaded machine) |
| `make tables` | regenerates `rtl/sop_tables_pkg.sv` from py3gpp | regenerates `rtl/ldpc/sop_ldpc_tables_pkg.sv` from py3gpp, with the edge order searched on the cycle model (about 70 s) | nothing: the front end has no generated table, and the target says so |

# Owerri-MBIST

Owerri-MBIST is an in-system memory BIST engine placed in front of a DDR4
controller. It tests one DDR4-2400 x72 channel through the controller's AXI4
port, where each 576-bit beat is one BL8 burst, while two mission AXI4 ports
for the traffic manager and the control CPU keep their path to the same
controller. Software programs it over APB and receives one interrupt. The
block runs on one 320 MHz clock.

## 1. Block diagram

```
                APB ──► ow_regs ──► irq
                          │ configuration, program, commands, status
                          ▼
 ow_seq ──step──► ow_addr ──step──► ow_issue ──AR, AW, W──► ow_share ◄── traffic manager AXI4
                    ▲                  │   ▲                  │  │  ◄── control CPU AXI4
                    └── read return ◄──┘   └────── R, B ──────┘  │
                    │                                            ▼
                    ▼ decoded reads                 controller AXI4 (576-bit beats)
                  ow_cmp ──fail masks──► ow_fmap ──log and counters──► ow_regs
```

## 2. Features

The features below are built and tested. Known weaknesses and unmet checks
are listed in `doc/known_issues.rst`.

* Three modes chosen at run time. Offline, the BIST owns the channel once
  forwarded mission transactions have completed, and mission requests get
  SLVERR in request order per ID. Online, the BIST runs inside up to four
  quarantine windows at its share while mission traffic runs everywhere else.
  Diagnostic, one element loops over its range inside a window until ABORT.
* Quarantine windows written in shadow registers and committed atomically,
  with a pending set behind a drain, a firewall that answers mission fragments
  inside a closed window with DECERR, a drain of the mission fragments granted
  before a commit, the old version of each changed window held closed while
  BIST ops of that window remain and released on its own, a check of every
  BIST request against its windows, and a window-change stop.
* Mission bursts of up to 256 beats cut into two-beat fragments ahead of the
  arbiters, with their responses merged back into one response per burst.
* Token-bucket BIST share in steps of 1/256 with a cap of eight tokens, beside
  weighted round robin between the mission ports. BIST requests wait in a
  request stage with their window decisions, so one channel can be granted
  in consecutive cycles online and in diagnostic mode.
* 64-instruction program store with March elements (up or down, column, row
  or bank group fastest, one to six read or write ops with inversion), loops
  nested four deep, row hammering one read at a time and retention pauses.
* Run-time bit-select map between rank, bank group, bank, row and column and
  the AXI address, with its check at START and at every window commit.
* Single-beat bursts with 128 reads and 64 writes in flight, per-address
  program order under a controller that reorders across IDs, element fences
  and same-row ordering in elements that mix reads and writes.
* Expected data regenerated at read return from the seed, the address and the
  background (solid, checkerboard, row and column stripes, keyed mixing), with
  per-beat and per-DQ fail masks.
* 256-record failure log, saturating DQ, column and row counters, and lane,
  row and column storm summaries.
* 64 Kbit row bitmap over a programmable 4,096-row window across all 16 banks,
  held in two copies so that register reads never wait on updates, and a
  classifier that labels each record cell, row, column, DQ or bank.
* Stray-response detection, abort, BIST soft reset and block reset under
  mission traffic.

## 3. Running

The test command is

```
make ci
```

which runs lint, every listed test on the simulator, the synthesis design rule
check, line and branch coverage, the formal proofs and the mutant table. Tests
are listed in `dv/lists/*.tests` and run by `dv/run.py`. The make targets are
listed below.

| Target     | Contents                                                        |
|------------|-----------------------------------------------------------------|
| `lint`     | Verilator `-Wall` and slang on the design and its checkers      |
| `test`     | every listed test on the simulator, from a random start state  |
| `elab`     | synthesis design rule check (latches, loops, drivers)          |
| `coverage` | the tests on Verilator, with line and branch coverage           |
| `formal`   | the SymbiYosys proofs of `formal/` (see `formal/README.rst`)    |
| `mutants`  | the deliberate test bugs of `dv/mutants/mutants.tsv`           |
| `synth`    | synthesis of the full design for ASAP7 at the slow corner       |
| `pnr`      | layout of each unit (`UNIT=` picks one), timing at both corners, equivalence of the routed netlist, then `gates` |
| `gates`    | the synthesized `ow_top` on the simulator: control outputs after reset from x, and a short March C- run with injected faults against the reference model |
| `formal-online` | the wait-bound proof with windows and online BIST grants, outside CI |
| `model`    | the Murphi protocol models of `model/`, outside CI              |

Outputs are written below `build/`. The tools, their versions and the tool
behind each target are described in `tools/README.rst`. `make pnr`,
`make gates` and `make formal-online` run outside CI.

## 4. Measured results

The results below come from the make target named in each row.

| Figure | Target | Measured | Make target |
|--------|--------|----------|-------------|
| Sequential read element, accepted bursts a cycle | at least 0.9 | 1.000 | `make test` (top_streaming_rate) |
| Sequential write element, accepted bursts a cycle | at least 0.9 | 1.000 | `make test` (top_streaming_rate) |
| Read-then-write element, row fastest | 0.9 (design budget) | 0.955 | `make test` (top_streaming_rate) |
| Read-then-write element, column fastest | 0.9 (design budget) | 0.015 | `make test` (top_streaming_rate) |
| Diagnostic read-only and write-only loops at SHARE 255, no mission traffic, accepted bursts a cycle | at least 0.9 | 0.998 and 0.987 | `make test` (top_online_diag_full_rate) |
| First six fault classes caught under March C-, log equal to the model | all | all | `make test` (top_march_fault_classes) |
| Random fault sets classified correctly | at least 190 of 200 | 199 of 200 | `make test` (top_diag_score_1 to 10) |
| BIST share of data beats at SHARE 32, both ports saturating, every 4,096-cycle window | 11.5% to 13.5% | 12.30% to 12.66% | `make test` (top_online_share_reads_1 to top_online_share_ar_r_stalls) |
| The same against a controller with no queue limit and a slow return | 11.5% to 13.5% | 12.14% to 12.75% | `make test` (top_online_share_slow_reads, top_online_share_slow_writes) |
| Longest mission wait for a grant beside an online run, counted cycles | at most 12 | 8 (SHARE 32), 11 (SHARE 255) | `make test` (top_online_wait_online, top_online_wait_share_top) |
| Longest mission wait for a grant beside a diagnostic run, counted cycles | at most 12 | 10 | `make test` (top_online_wait_diagnostic) |
| Worst setup slack at 320 MHz, slow corner, ideal clocks before placement | at least 0 ps | +905 ps | `make synth` |
| Cells (registers) | | 301,522 (63,919) | `make synth` |
| Line and branch coverage | at least 90% each | 99.4% and 97.9% | `make coverage` |
| Mutants killed | every row, at most 2 waived | 38 killed, 2 waived, of 40 rows | `make mutants` |
| Units routed with no DRC violation and no negative setup or hold slack at 320 MHz, WC and BC corners | all seven | six (all but ow_issue) | `make pnr` |
| Worst slack after routing, ow_issue: setup WC/BC, hold WC/BC | at least 0 ps | +1273/+1678, +47.5/+8.3 ps | `make pnr UNIT=ow_issue` |
| Router DRC violations, ow_issue | 0 | 314 | `make pnr UNIT=ow_issue` |
| Worst slack after routing, ow_cmp: setup WC/BC, hold WC/BC | at least 0 ps | +1119/+1161, +40.8/+7.4 ps | `make pnr UNIT=ow_cmp` |
| Worst slack after routing, ow_fmap: setup WC/BC, hold WC/BC | at least 0 ps | +845/+1024, +45.6/+9.6 ps | `make pnr UNIT=ow_fmap` |
| Worst slack after routing, ow_regs: setup WC/BC, hold WC/BC | at least 0 ps | +983/+1094, +29.7/+8.3 ps | `make pnr UNIT=ow_regs` |
| Worst slack after routing, ow_addr: setup WC/BC, hold WC/BC | at least 0 ps | +760/+985, +65.8/+8.8 ps | `make pnr UNIT=ow_addr` |
| Worst slack after routing, ow_seq: setup WC/BC, hold WC/BC | at least 0 ps | +1104/+1152, +67.1/+9.3 ps | `make pnr UNIT=ow_seq` |
| Worst slack after routing, ow_share: setup WC/BC, hold WC/BC | at least 0 ps | +742/+974, +41.6/+7.1 ps | `make pnr UNIT=ow_share` |
| Routed netlists proved equal to their RTL with no open value | every unit | all seven | `make pnr` |
| Control outputs known after reset from x, synthesized ow_top | all | all | `make gates` |
| Offline March C- with stuck-at, transition and coupling faults on the synthesized ow_top, log and counters equal to the model | pass | pass | `make gates` |

The share figures cover bursts of 1, 4, 16 and 256 beats, reads, writes and
both, and controller stalls on every channel, with March C- walked bank group
fastest. Walked column fastest, its mixed elements keep the steps of one row
in order and take 1.64% to 1.83% (top_online_share_column_walk), as listed in
the known issues, as does the column-fastest read-then-write rate. The one
missed fault set is explained there too. The proofs, their sizes and depths
are listed in `formal/README.rst`.

Layout runs unit by unit, because the design is about 300,000 cells. Each
unit is synthesized as the top, with its interface ports flattened by the
synthesis tool, and taken through the stock flow from `syn/config.mk` and
`syn/ow_top.sdc`. The macros of ow_fmap are placed from `syn/ow_fmap_macros.tcl`
in four columns with their pins facing open rows, and ow_share takes the
platform's hold buffers. Every unit was laid out on the RTL of this
repository. ow_issue leaves 314 router DRC violations on M4 at its left edge
after two attempts, so `make pnr` fails on it and no release is declared.
This miss is in the known issues. The gate-level March C- run covers two rows
of two bursts, the smallest range in which the up and down walks both cross a
column and a row boundary. The tools behind each target are described in
`tools/README.rst`.

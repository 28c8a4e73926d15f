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

The features below are built and tested. What is not built yet is listed in
`doc/known_issues.rst`.

* Offline BIST runs: the BIST owns the channel once forwarded mission
  transactions have completed, and mission requests get SLVERR in request order
  per ID.
* 64-instruction program store with March elements (up or down, column, row
  or bank group fastest, one to six read or write ops with inversion), loops
  nested four deep, row hammering one read at a time and retention pauses.
* Run-time bit-select map between rank, bank group, bank, row and column and
  the AXI address, with its check at START.
* Single-beat bursts with 128 reads and 64 writes in flight, per-address
  program order under a controller that reorders across IDs, element fences
  and same-row ordering in elements that mix reads and writes.
* Expected data regenerated at read return from the seed, the address and the
  background (solid, checkerboard, row and column stripes, keyed mixing), with
  per-beat and per-DQ fail masks.
* 256-record failure log, saturating DQ, column and row counters, and lane,
  row and column storm summaries.
* 64 Kbit row bitmap over a programmable 4,096-row window across all 16 banks,
  and a classifier that labels each record cell, row, column, DQ or bank.
* Mission pass-through in online mode, weighted round robin between the mission
  ports, stray-response detection, abort, BIST soft reset and block reset under
  traffic.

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
| `model`    | the Murphi protocol models of `model/`, outside CI              |

Outputs are written below `build/`. The tools, their versions and the tool
behind each target are described in `tools/README.rst`.

## 4. Measured results

The results below come from the make target named in each row.

| Figure | Target | Measured | Make target |
|--------|--------|----------|-------------|
| Sequential read element, accepted bursts a cycle | at least 0.9 | 1.000 | `make test` (top_streaming_rate) |
| Sequential write element, accepted bursts a cycle | at least 0.9 | 1.000 | `make test` (top_streaming_rate) |
| Read-then-write element, row fastest | 0.9 (design budget) | 0.969 | `make test` (top_streaming_rate) |
| Read-then-write element, column fastest | 0.9 (design budget) | 0.015 | `make test` (top_streaming_rate) |
| First six fault classes caught under March C-, log equal to the model | all | all | `make test` (top_march_fault_classes) |
| Random fault sets classified correctly | at least 190 of 200 | 199 of 200 | `make test` (top_diag_score_1 to 10) |
| Longest mission wait for a grant, counted cycles | at most 12 | 10 | `make test` (share_grant_wait_bound) |
| Worst setup slack at 320 MHz, slow corner, ideal clocks before placement | at least 0 ps | +907 ps | `make synth` |
| Cells (registers) | | 252,378 (56,225) | `make synth` |
| Line and branch coverage | at least 90% each | 98.7% and 98.1% | `make coverage` |
| Mutants killed | 30, at most 2 waived | 29 killed, 1 waived | `make mutants` |

The read-then-write rate with the column fastest is one step per read and
write round trip, because steps of one row are kept in order to catch coupling
between its columns. The online sharing target is not measured yet, and the
one missed fault set is explained in the known issues. The proofs, their
sizes and depths are listed in `formal/README.rst`.

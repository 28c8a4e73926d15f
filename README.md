# Owerri-MBIST

This repository holds two blocks for one DDR4-2400 x72 packet-buffer channel
of a router line card. Each block has its own top, units, specification,
tests and results, and both share the library of elastic buffers, FIFOs, RAM
wrappers and bound checkers in `rtl/lib` and `rtl/checkers`.

* `ow_top`, the memory BIST engine in front of the DDR4 controller
  (section 1).
* `ow_trn_top`, the DRAM PHY's training and drift-tracking logic between the
  controller's DFI and the PHY's DFI (section 2).

Known weaknesses, failing tests and unmet checks are listed in the known
issues, section 2 for the BIST and section 3 for the training block. The
documents and their files are listed in section 4.

## 1. BIST block (ow_top)

Owerri-MBIST is an in-system memory BIST engine placed in front of a DDR4
controller. It tests the channel through the controller's AXI4 port, where
each 576-bit beat is one BL8 burst, while two mission AXI4 ports for the
traffic manager and the control CPU keep their path to the same controller.
Software programs it over APB and receives one interrupt. The block runs on
one 320 MHz clock. Its specification is the Owerri-MBIST interface
specification, and its register header is `include/ow_regs.h`.

### 1.1 Block diagram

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

### 1.2 Features

The features below are built and tested.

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
* Mission INCR bursts of up to 256 beats cut into one-beat fragments ahead of
  the arbiters, with their responses merged back into one response per burst.
* Token-bucket BIST share in steps of 1/256 with a cap of eight tokens, beside
  interleaved weighted round robin between the mission ports. The BIST goes
  ahead of the mission ports unless a waiting mission fragment would then
  miss its bound, so every fragment is granted within 12 counted cycles and
  taken by the controller within 12 of its wait there. The BIST takes its
  share beside one controller channel that moves in 30% of cycles, at equal
  or uneven port weights. BIST requests wait in a request stage with their
  window decisions, so one channel can be granted in consecutive cycles
  online and in diagnostic mode.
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

### 1.3 Measured results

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
| BIST share of data beats at SHARE 32, both ports saturating, every 4,096-cycle window from 4,096 cycles after START | 11.5% to 13.5% | 12.33% to 12.63% | `make test` (top_online_share_reads_1 to top_online_share_ar_r_stalls) |
| The same against a controller with no queue limit and a slow return | 11.5% to 13.5% | 11.85% to 12.93% | `make test` (top_online_share_slow_reads, top_online_share_slow_writes) |
| The same with both ports writing and the controller holding AWREADY, WREADY and BVALID low in 20% of cycles, every window from START | 11.5% to 13.5% | 12.45% to 12.74% | `make test` (top_online_share_pushback_1, top_online_share_pushback_2) |
| The same with one controller channel slow (WREADY, RVALID, ARREADY, AWREADY or BVALID in 30% of cycles), a write-only or read-only element, PORT_WEIGHT equal or as uneven as 4 and 1 or 1 and 4, every window from START | 11.5% to 13.5% | 11.96% to 12.73% | `make test` (top_online_share_slow_w to top_online_share_slow_b_1_4, 18 tests) |
| Longest mission wait for a grant beside an online run, counted cycles to the controller port | at most 12 | 11 (SHARE 32), 12 (SHARE 255) | `make test` (top_online_wait_online, top_online_wait_share_top) |
| Longest mission wait for a grant beside a diagnostic run, counted cycles to the controller port | at most 12 | 11 | `make test` (top_online_wait_diagnostic) |
| Longest mission wait for a grant, counted cycles to the grant and to the controller port | at most 12 | at most 12 both, for every weight and weight change, and refusal changes no closer than every other cycle | `make formal` (wait_arb) |
| Worst setup slack at 320 MHz, slow corner, ideal clocks before placement | at least 0 ps | +875 ps | `make synth` |
| Cells (registers) | | 328,756 (70,912) | `make synth` |
| Line and branch coverage | at least 90% each | 99.4% and 98.0% | `make coverage` |
| Mutants of the BIST table killed | every row, at most 2 waived | 39 killed, 1 waived, of 40 rows | `make mutants` |
| Units routed with no router DRC violation, every net routed, and no negative setup or hold slack at 320 MHz, WC and BC corners | all seven | all seven | `make pnr` |
| Worst slack after routing, ow_issue: setup WC/BC, hold WC/BC | at least 0 ps | +393/+812, +83.4/+15.4 ps | `make pnr UNIT=ow_issue` |
| Worst slack after routing, ow_share: setup WC/BC, hold WC/BC | at least 0 ps | +96/+431, +67.7/+7.5 ps | `make pnr UNIT=ow_share` |
| Worst slack after routing, ow_fmap: setup WC/BC, hold WC/BC | at least 0 ps | +271/+351, +39.9/+8.3 ps | `make pnr UNIT=ow_fmap` |
| Worst slack after routing, ow_cmp: setup WC/BC, hold WC/BC | at least 0 ps | +272/+351, +58.7/+7.0 ps | `make pnr UNIT=ow_cmp` |
| Worst slack after routing, ow_regs: setup WC/BC, hold WC/BC | at least 0 ps | +225/+322, +31.4/+4.6 ps | `make pnr UNIT=ow_regs` |
| Worst slack after routing, ow_addr: setup WC/BC, hold WC/BC | at least 0 ps | +788/+966, +35.4/+7.0 ps | `make pnr UNIT=ow_addr` |
| Worst slack after routing, ow_seq: setup WC/BC, hold WC/BC | at least 0 ps | +271/+344, +22.3/+7.2 ps | `make pnr UNIT=ow_seq` |
| Hold cells, share of the unit's cell area | | ow_issue 56,560 (25.5%), ow_share 34,753 (15.3%), ow_cmp 14,285 (17.7%), ow_fmap 10,258 (11.7%), ow_regs 5,636 (10.4%), ow_addr 4,059 (30.5%), ow_seq 1,111 (12.1%) | `make pnr` |
| Routed netlists proved equal to their RTL with no open value | every unit | all seven | `make pnr` |
| Control outputs known after reset from x, synthesized ow_top | all | all | `make gates` |
| Offline March C- with stuck-at, transition and coupling faults on the synthesized ow_top, log and counters equal to the model | pass | pass | `make gates` |

The share figures cover bursts of 1, 4, 16 and 256 beats, reads, writes and
both, and controller stalls on every channel, with March C- walked bank group
fastest. Walked column fastest, its mixed elements keep the steps of one row
in order and take 1.99% to 2.79% (top_online_share_column_walk), as listed in
the known issues, as does the column-fastest read-then-write rate. The one
missed fault set is explained there too, and so are the limits of the share
beside a channel slower than in the tests and with bursts sent whole. The
wait figures of the tests are measured at the ports, from the cycle after a
burst's handshake to the fragment's arrival at the controller port. The
proof counts both to the grant and to the controller port. The proofs, their
sizes and depths
are listed in Owerri-MBIST formal proofs, sections 1 and 6.

Layout runs unit by unit, because the design is about 330,000 cells. Each
unit is synthesized as the top, with its interface ports flattened by the
synthesis tool, and taken through the stock flow from `syn/config.mk` and
`syn/ow_top.sdc`. The macros of ow_fmap and ow_issue are placed from
`syn/ow_fmap_macros.tcl` and `syn/ow_issue_macros.tcl` with their pins facing
open rows, ow_share takes the platform's hold buffers, and ow_addr and
ow_issue run a second hold repair after the clock tree. The ports of every
unit are timed from a port clock whose 100 ps latency is a budget for the
clock at the far side of the port, not a measured tree. Each net between two
units has an arrival time at its driver, and its two ends share one cycle for
setup. For hold the driver is held to 150 ps after the edge and the receiver
assumes no change before 100 ps. The firewall decode and the window compare
both lie inside ow_share, so the firewall round trip is one timed path. Every
unit was laid out under these constraints. ow_share and the gate-level rows
come from `make pnr UNIT=ow_share` and `make gates` on the RTL of this
repository, and the six other units from one `make pnr` run on RTL that
differs from it only in ow_share and in comments. What the unit budgets leave
to the assembled block is stated in the known issues. The gate-level March C-
run covers two rows of two bursts, the smallest range in which the up and down
walks both cross a column and a row boundary. The tools behind each target are described in
Owerri-MBIST Tools, section 3.

## 2. PHY training block (ow_trn_top)

ow_trn_top sits between the DDR4 controller's DFI and the PHY's DFI of the
same channel, at a 1:4 frequency ratio, so each DFI cycle carries four command
phases and one 576-bit burst each way. It passes mission traffic through one
register stage each way, takes the DFI from the controller through the
PHY-master handshake to train the PHY's delays and reference voltages, and
then keeps the read and write timing centered while voltage and temperature
drift. The PHY's delay lines, the DRAM and the controller are testbench
models. The block runs on the DFI clock (300 MHz in the system) and is
synthesized at the BIST's 320 MHz. Its specification is the Owerri PHY
training interface specification, its design the Owerri PHY training
architecture, and its register header `include/ow_trn_regs.h`.

### 2.1 Block diagram

```
 controller DFI ──► ow_trn_dfi ──► PHY DFI            APB ──► ow_trn_regs ──► irq
                      ▲   │ returned bursts by tag
      commands, data  │   ├──────────────► ow_trn_eye ◄── write-leveling samples
 ow_trn_seq ──ops──► ow_trn_cmd           │ votes, edges, centers, deskews
     │  ▲                  ▼              ▼
     │  └── windows ◄── ow_trn_track ◄── phase and gate flags of every read
     │                     │ one-tap steps
     └── sweep codes ──► ow_trn_codes ──► PHY code channel
```

### 2.2 Features

The features below are built and tested at the top level against the
testbench's controller, PHY and DRAM models.

* Registered pass-through of every DFI signal, one cycle each way at full
  rate, with the command, write-data and read-data paths switching owner on
  their own: commands at the grant, write data once the controller's last
  write burst has passed, and read data never, because every read enable
  enters an in-order tag queue with its owner, rank and code epoch and each
  returning burst is routed by its tag.
* PHY-master requests with a grant limit (NO_GRANT), late acks ignored, and a
  controller command or write enable during the block's ownership dropped,
  counted and raising the interrupt.
* DDR4 command generation (MRS, ACT, PRE, PREA, REF, WR, RD, MPR write and
  read, write-leveling strobes) with commands in phase 0, data enables in any
  phase and write data rotated across the DFI cycle boundary, every timing
  from registers, and training patterns regenerated from the seed and the
  read's tag.
* Training of any rank mask: write leveling coarse then fine with the other
  ranks' outputs off, gate training in MPR mode with the read preamble
  training mode, read eye with per-bit deskew, read Vref scan, write-leveling
  cycle select, write eye with per-bit deskew, and write Vref in the MR6
  VrefDQ training mode, each point voted k of N. Failing lanes are masked per
  rank and step and return to the codes the PHY held when the step began
  (0 for a code not written since the block reset), while every other step
  and rank still runs, and the run ends FAILED only at
  the end. ABORT restores the DRAM's mode registers and hands
  the DFI back.
* Refresh while the block owns the DFI: the debt at the grant paid at once, a
  per-rank debt counter at tREFI, refreshes pulled in before write-leveling,
  MPR and VrefDQ training modes, and long sweeps split with a mode exit.
* A master copy of every code and eye edge for four ranks, updated when the
  PHY accepts a code, with the code channel shared by sweep codes, tracking
  steps and software overrides in that order.
* Passive read tracking of the read DQS and gate delays from the PHY's phase
  and gate flags, with code epochs that drop the votes of bursts sampled
  before a step applied, write tracking windows (92 cycles from grant to
  release with the PHY model's read latency), drift limits that hold and
  flag a lane, locks and software overrides, with probes, steps and
  overrides told apart by the source of each code transfer.

### 2.3 Measured results

The results below come from the make target named in each row. The runs in
`make test` use reduced sweeps or shortened lengths where the row says so,
with every step still running. The full-length runs are listed in
`dv/lists/full` and run under `make trn-full`, outside CI.

| Figure | Target | Measured | Make target |
|--------|--------|----------|-------------|
| Every DFI signal passed through, one cycle each way, full rate | no lost or added cycle | 2,998 random cycles, no mismatch | `make test` (trn_passthrough_random) |
| Controller reads and writes in flight at the hand-over returned to the controller | all | all | `make test` (trn_handover_traffic, trn_handover_read_in_flight, trn_handover_writes_in_flight) |
| Gate from the preamble middle | within ±16 taps (1/8 CK) | within 1 tap | `make test` (trn_read_train_1 to 3, trn_train_accuracy_1 to 3) |
| Read and write sample point of every bit from the model's eye center | within ±1 tap | within 1 tap | `make test` (trn_read_train_1 to 3, trn_write_train_1 and 2, trn_train_accuracy_1 to 3) |
| Write leveling from CK alignment, with the right whole CK, fly-by over one CK | within ±1 tap | within 1 tap | `make test` (trn_write_train_1 and 2, trn_train_accuracy_1 to 3) |
| Read and write Vref from the model's optimum | within ±2 steps | read within 2, write within 1 | `make test` (trn_train_time, trn_train_accuracy_1 to 3) |
| Random skew sets trained within every bound above, no mission error afterwards | 100 of 100 | 100 of 100 | `make trn-full` (trn_train_accuracy_full_001 to 100) |
| Dead bits, dead bytes and narrow eyes on reads and writes, two ranks, exactly those in the fail masks, FAILED with the interrupt | exact | exact | `make test` (trn_write_fail_ranks, trn_read_dead_bit, trn_read_narrow_bit) |
| A byte whose read Vref optimum is far from the default | trained, not failed | trained | `make test` (trn_read_far_vref) |
| Training time, one rank, every step, defaults, N = 8, refreshes included | at most 250,000 DFI cycles | 174,986 | `make test` (trn_train_time) |
| Refreshes owed and pulled in per rank, DRAM model's count | at most 8 each | 0 to 9 owed and at most 8 pulled in on the DRAM model's grid, whose phase differs from the block's, so the model allows one owed beyond eight (known issues, section 3) | `make test` (trn_refresh_grant_debt, trn_refresh_grant_no_postponed, trn_refresh_pull_in, trn_refresh_two_ranks, trn_write_refresh_two_ranks) |
| Read tracking, 1 tap per 1,000 cycles, ±24 taps (read DQS) and ±96 taps (gate), 400,000 cycles | within ±2 taps, no mission error | read DQS within 1, gate within 2, no error | `make trn-full` (trn_track_read_full); 100,000 cycles in `make test` (trn_track_read) |
| Write tracking, 1 tap per 50,000 cycles, ±24 taps, two ranks, 600,000 cycles | within ±2 taps, windows at most 1% and 96 cycles | worst 3 taps (missed), windows 0.74% and 92 cycles, no mission error | `make trn-full` (trn_track_write_full); 120,000 cycles in `make test` (trn_track_write) |
| Back-to-back reads under drift, threshold 4 | one step per threshold crossing | at least 4 fresh bursts between two steps of a byte | `make test` (trn_drift_back_to_back) |
| Ramp past a field end and past the drift limit | lane held and flagged, interrupt | held at 127 and at trained − 32, flagged, interrupt | `make test` (trn_drift_field_limit) |
| Worst setup slack at 320 MHz, slow corner, ideal clocks before placement | at least 0 ps | +805 ps | `make synth-trn` |
| Cells (registers) | | 127,334 (28,575) | `make synth-trn` |
| Hand-over model, states explored with no error | pass | 3,306,294 | `make model` |
| Mutants of the training block's table killed | every row, at most 2 waived | 28 killed, 2 waived, of 30 rows | `make mutants` |

## 3. Running

The test command is

```
make ci
```

which runs lint, the synthesis design rule check, the training block's tests
on the simulator, the BIST's tests on Verilator with line and branch coverage,
the formal proofs and the mutant tables. Each listed test runs once in CI.
`make test` runs the tests of both blocks on the simulator. Tests of both
blocks are listed in `dv/lists/*.tests` (the training block's lists start with
`trn-`) and run by `dv/run.py`. The make targets are listed below.

| Target     | Contents                                                        |
|------------|-----------------------------------------------------------------|
| `lint`     | Verilator `-Wall` and slang on both blocks and their checkers   |
| `test`     | every listed test of both blocks on the simulator, from a random start state |
| `test-trn` | the training block's tests on the simulator                    |
| `elab`     | synthesis design rule check of both blocks (latches, loops, drivers) |
| `coverage` | the BIST's tests on Verilator from a random start state, with line and branch coverage |
| `formal`   | the SymbiYosys proofs of the BIST in `formal/` |
| `mutants`  | the deliberate test bugs of `dv/mutants/mutants.tsv` (BIST) and `dv/mutants/trn_mutants.tsv` (training block) |
| `synth`    | synthesis of the BIST for ASAP7 at the slow corner              |
| `synth-trn` | synthesis of the training block for ASAP7 at the slow corner   |
| `pnr`      | layout of each BIST unit (`UNIT=` picks one), timing at both corners, equivalence of the routed netlist, then `gates` |
| `gates`    | the synthesized `ow_top` on the simulator: control outputs after reset from x, and a short March C- run with injected faults against the reference model |
| `trn-full` | the full-length runs of the training block in `dv/lists/full`, outside CI |
| `formal-online` | the wait-bound proof with windows and online BIST grants, outside CI |
| `model`    | the Murphi protocol models of `model/`, outside CI              |

Outputs are written below `build/`. The tools and their versions are
described in Owerri-MBIST Tools, section 1, and the tool behind each target
in its section 3. Their commands and settings are kept in `tools/`. `make pnr`,
`make gates`, `make synth`, `make synth-trn`, `make trn-full`,
`make formal-online` and `make model` run outside CI.

## 4. Documents

The documents of both blocks and their files are listed below. The design
notes of each unit are in `doc/design/`.

| Title | File |
|-------|------|
| Owerri-MBIST interface specification | `doc/interface.rst` |
| Owerri-MBIST architecture | `doc/architecture.rst` |
| Owerri-MBIST top-level BIST testbench | `doc/verification.rst` |
| Owerri-MBIST top-level mission and reset tests | `doc/verification_mission.rst` |
| Owerri PHY training interface specification | `doc/trn_interface.rst` |
| Owerri PHY training architecture | `doc/trn_architecture.rst` |
| Owerri PHY training block verification | `doc/trn_verification.rst` |
| Design review | `doc/design_review.rst` |
| Known issues | `doc/known_issues.rst` |
| Owerri-MBIST formal proofs | `formal/README.rst` |
| Owerri-MBIST Tools | `tools/README.rst` |

# Owerri-MBIST

Owerri-MBIST is an in-system memory BIST engine placed in front of a DDR4
controller. It tests one DDR4-2400 x72 channel through the controller's AXI4
user port while two mission AXI4 ports, for the traffic manager and the control
CPU, keep their path to the same controller. Software programs it over APB and
receives one interrupt. The block runs on one 320 MHz clock.

## 1. Block Diagram

```
                    APB --> ow_regs --> irq
                               |
                               | program, control, windows, share
                               v
 ow_seq --steps--> ow_addr --steps--> ow_issue --BIST AXI--> ow_share <-- traffic manager AXI
                     ^                   |                      |     <-- control CPU AXI
                     +---read returns----+                      v
                     |                           controller AXI (576-bit beats)
                     v decoded reads
                   ow_cmp --fail masks--> ow_fmap --log, bitmap--> ow_regs
```

## 2. Features

The block has these features:

* March and data-pattern engine with 128 reads in flight
* 64-instruction program store with repeat loops, row hammering and retention pauses
* run-time bit-select map from rank, bank group, bank, row and column to the AXI address
* expected data regenerated at read return, with per-beat and per-DQ fail masks
* 256-record failure log, 64 Kbit row bitmap and fault classification
* offline, online and diagnostic modes, with up to four quarantine windows
* token-bucket bandwidth share for the BIST and weighted round robin between mission ports

## 3. Running

The test command is

```
make ci
```

which runs lint, the unit and top-level tests on the simulator, and the
synthesis design rule check. Tests are listed in `dv/lists/*.tests` and run by
`dv/run.py`. Known issues are listed in `dv/lists/known_issues.txt`.

The make targets are these:

| Target     | Contents                                                      |
|------------|---------------------------------------------------------------|
| `lint`     | Verilator `-Wall` and slang on the design and its checkers    |
| `test`     | every listed test on the simulator, from random start state  |
| `elab`     | synthesis design rule check (latches, loops, drivers)        |
| `coverage` | the tests on Verilator, with line and branch coverage         |
| `synth`    | synthesis of the full design for ASAP7 at the slow corner     |
| `model`    | the Murphi protocol models in `model/`, outside CI           |
| `mutants`  | the planted test bugs of `dv/mutants/mutants.tsv`            |

Outputs are written below `build/`.

## 4. Measured Results

The results below are filled in from the make target named in each row.

| Figure | Target | Measured | make target |
|--------|--------|----------|-------------|
|        |        |          |             |

## 5. Tools

The tools and their versions, and the tool behind each make target, are
described in `tools/README.rst`.

# Canmore-LLC

Canmore-LLC is a memory-side last-level cache slice in SystemVerilog. One slice holds 2 MiB in
16 ways with 64-byte lines. It sits between one AXI4 slave port from the coherence home nodes and
one AXI4 master port to the DDR5 memory controllers, and it is configured over APB. Replacement
is 2-bit SRRIP with a bank-aware victim search that steers write-backs towards DDR5 banks with no
pending write. The target is ASAP7 at 400 MHz.

The repository also holds the DDR5 memory controller that sits behind the slices, one per
channel (top `cml_mc`, see DDR5 memory controller below). Every feature of its architecture,
error handling, scrub, refresh management and DFI updates included, is built and tested at its
top level, and a system test runs it with the slice. It has no release yet (see Release
state).

```
             AXI4 slave                      APB          bank hint sideband
                 |                            |            |     |      |
          +------v------+  maintenance  +-----v----+   +---v-----v------v---+
          | cml_req_in  |<--------------| cml_csr  |-->|      cml_blp       |
          | queues, WDB |  steps        | registers|   | tracker, sweep,    |
          | holds, issue|               | seq, log |   | XOR bank hash      |
          +--+-------^--+               +----------+   +---------^----------+
     passes  |       | B                                         | set, hint
          +--v-------+---+   victim    +----------------+        |
          | cml_tag_pipe |<----------->| cml_repl       |--------+
          | tag rows,    |             | SRRIP, lanes,  |
          | SECDED, W    |             | bank search    |
          +--+--------+--+             +----------------+
    data ops |        | allocate, attach
          +--v-----+  +--v-------+      AR/R      +-----------------+
          |cml_data|<-+ cml_mshr +--------------->|                 |
          | 2 beat |  +----^-----+                |  AXI4 master    |
          | banks, |       | forward              |  to the memory  |
          | R out  |  +----+-----+     AW/W/B     |  controllers    |
          |        |->| cml_wbq  +--------------->|                 |
          +---+----+  +----------+                +-----------------+
              | R
              v  AXI4 slave R
```

## Features

- 2 MiB, 16 ways, 2048 sets, 64-byte lines; a 256 KiB build (256 sets) from the same RTL for
  layout.
- AXI4 slave with 46-bit addresses, 256-bit data and 8-bit IDs. Reads and writes of 32-byte
  beats, one or two beats, INCR or WRAP, within one line. Per-ID ordering, a four-entry ID wait
  buffer, partial writes merged by byte strobe in a write data buffer, W before AW.
- Non-blocking: 32 miss trackers, each merging up to four secondary requests, fills returned in
  any order and interleaved across IDs.
- Early return of read misses: the read that allocates a tracker gets its burst from the fill
  beats, with the requested beat asked for first, while the beats are written into the array.
  Up to four such bursts wait whole in the data unit and join the R order at a burst boundary.
- 16-entry write-back buffer with forwarding to misses, pinning, and ordered re-eviction.
- SECDED on every tag entry and every 64-bit data word, with poison carried on WUSER and RUSER.
- 2-bit SRRIP and a bank tracker of 256 bits with a programmable XOR bank hash, peer hints from
  the other slices, controller clears and a sweep timeout.
- APB registers for control, hash masks, the sweep interval, set/way clean and
  clean-and-invalidate, clean-all, the error log and interrupts. A C header is in
  `sw/include/cml_regs.h`.

The interface, registers and ordering rules are specified in `doc/interface.rst`. The
microarchitecture is described in `doc/microarchitecture.rst`, the design review in
`doc/design_review.rst`, the tests in `doc/test_plan.rst` and the protocol models in
`doc/models.rst`.

## Layout of the repository

| folder | contents |
|---|---|
| `rtl/` | RTL, one module per file, and the file lists `cml_llc.f` (2 MiB), `cml_llc_layout.f` (256 KiB) and `cml_mc.f` (memory controller) |
| `dv/tb/` | top-level testbench, bus-functional models and reference model |
| `dv/unit/` | unit testbenches |
| `dv/bank/` | DDR5 controller model, peer hint generators and the bank-parallelism tests |
| `dv/model/` | Murphi protocol models |
| `dv/formal/` | SymbiYosys harnesses and `.sby` files |
| `dv/netlist/` | gate-level testbench of the synthesized netlist |
| `dv/mc/` | memory controller top-level testbench, reference model, AXI and APB masters and DDR5 subchannel model |
| `dv/sys/` | system testbench of the slice with the memory controller |
| `dv/tests.list` | every test run by `make test` |
| `doc/` | specification and design notes (reStructuredText) |
| `syn/` | OpenROAD flow configuration and constraints, each unit's layout settings and port budgets (`syn/units/`), and the layout results with the kept abstracts of passing units (`syn/pnr_results.tsv`, `syn/pnr_results/`) |
| `scripts/` | test runner and report scripts |
| `sw/include/` | register headers of the slice (`cml_regs.h`) and the memory controller (`cml_mc_regs.h`) |

## Build and test

The tools are Verilator 5, slang, Yosys with the `read_slang` frontend, SymbiYosys with
Yices and ABC, and Python 3. Synthesis and layout also need the OpenROAD flow scripts with the
ASAP7 platform, found through `FLOW_HOME`, the netlist test needs Icarus Verilog 13,
and the protocol models need `rumur`. Every command runs from the repository root and writes only under
`build/`, except `make pnr` and `make mc_pnr`, which also record their results in
`syn/pnr_results.tsv`, `syn/mc/pnr_results.tsv` and the folders beside them, and
`make pnr_budgets` and `make mc_pnr_budgets`, which write the port budgets in `syn/units/` and
`syn/mc/units/`.

The test command is `make lint test elab`. CI runs it through `bash .ci/run`, and then runs
`make coverage mutants` and `make formal`.

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Werror` on both builds of the slice and on the memory controller. Any warning fails. Waivers sit in `rtl/lint.vlt`, each with its reason. |
| `make test` | Builds every testbench in `dv/tests.list` once and runs its tests in parallel. |
| `make elab` | Yosys reads each build of the slice and the memory controller with the RAM tiles as black boxes and fails on an undriven net, a latch, a logic loop or a multiply driven net. |
| `make coverage` | Runs the tests with Verilator line and branch coverage and fails below 90% of the RTL's points (exclusions with reasons in `dv/coverage/exclusions.txt`) or on an unhit cover point of the test plan. The `bank-full` line is left out, because the same test runs on the 256 KiB build, and each `top full` line runs on the 256 KiB build unless that build already runs it with the same seed. |
| `make mutants` | Applies each row of `dv/mutants/table.tsv` (deliberate test bugs) to a copy of `rtl/` and runs the test named in its row. Fails on a survivor that has no written waiver. |
| `make formal` | Runs every task of every `dv/formal/*.sby` in parallel, each within 300 s, and fails on anything but a proof or a reached cover. |
| `make bank_full` | The bank-parallelism test on the 2 MiB build with die-model peers and every victim checked, within a limit of 3,600 s (16 minutes on a machine running CI beside it, not part of CI). |
| `make bank_rates` | The bank figure with die-model and with random peers at several peer write rates and at the highest rate with no full controller queue (about 30 minutes on 3 jobs, not part of CI). |
| `make synth` | OpenROAD flow synthesis of the 2 MiB build, slow-corner timing before placement, and the area share of the tracker, hash and search logic, then `make mc_synth`. Fails when either fails. |
| `make mc_synth` | OpenROAD flow synthesis of the memory controller, slow-corner timing before placement and the area of each unit (not part of CI). Fails on negative setup slack, on a path not timed at the 2,500 ps period and on a missing unit. |
| `make pnr` | OpenROAD flow layout of the 256 KiB build, unit by unit, at both corners, a check of every unit's routing, DRC and slack, and the assembly of the slice from the kept abstracts of the units once all of them pass (not part of CI). `UNITS` names the units to lay out, by default those without a passing row for their present files in `syn/pnr_results.tsv`. `PNR_JOBS` units run at once and `PNR_ROUTES` of them in detailed route (default one each), with `NUM_CORES` threads per unit. The memory controller's units follow (`make mc_pnr`), and the target fails when either block fails. |
| `make mc_pnr` | The memory controller's part of `make pnr`: its units, unit by unit, with their rows in `syn/mc/pnr_results.tsv` (not part of CI). `UNITS`, `PNR_JOBS`, `PNR_ROUTES` and `NUM_CORES` as for `make pnr`. |
| `make pnr_budgets` | Synthesizes each unit of the 256 KiB build and writes the maximum delays of the ports between units into `syn/units/` (not part of CI). |
| `make mc_pnr_budgets` | The same for the memory controller's units, into `syn/mc/units/`, `PNR_BUDGET_JOBS` units at a time (not part of CI). |
| `make pnr_status` | Prints each row of `syn/pnr_results.tsv` and `syn/mc/pnr_results.tsv` and whether it is stale. |
| `make netlist` | Runs one directed test in Icarus from X on the synthesized netlist of the 256 KiB build and on that of the memory controller, and fails when either test fails or cannot run (not part of CI, see below). |
| `make model` | The Murphi protocol models of the slice and the memory controller (not part of CI). |
| `make clean` | Removes `build/`. |

`dv/tests.list` holds the slice's unit, top-level and bank tests, the memory controller's unit
tests (`unit cml_mc_*`) and top-level tests (`mc` lines), and the system test of the slice with
the controller (`sys` lines), so `make test` covers both blocks and the two together.

`make netlist` synthesizes the 256 KiB build (about ten minutes) and takes the controller's
netlist from the folder of `make mc_synth`, running that synthesis first when its netlist is
missing or stale (about 70 minutes on 2 cores). `NETLIST` and `NETLIST_MC` name existing
netlists instead. Both netlists run with the ASAP7 cell models and the simulation models of
the RAM tiles, with no initial value and nothing forced. The controller's test checks every
valid, ready, DFI command and enable and interrupt output for unknown bits in every cycle from
the first clock edge in reset, and the reset values that the specification gives. It then
brings the DRAM up through the registers, writes and reads whole lines on both ports before and
after a refresh, and checks the read data, the data held by its own subchannel models
(`dv/netlist`), the DFI command and data rules that those models check, and the bank clears.
The last lines name each block's result.

A test passes only when it exits with code 0 and its last line starts with `PASS `. A test
named in the known-issues table below still runs and has its result printed, but it is not
counted in the closing line `N passed, M failed`.

## Measured results

Figures from the 256 KiB build unless the row says otherwise. Synthesis figures are before
placement, at the slow corner, with no wire load.

| figure | target | measured | make target |
|---|---|---|---|
| first read-hit beat after the AR handshake, idle | at most 14 cycles | 11 cycles (both builds) | `make test` (`rd_hit_latency`) |
| R-channel busy, all-hit random reads of whole lines (two beats), no backpressure | at least 90% | 99.5% | `make test` (`rd_hit_stream_busy`) |
| write hits of whole lines, AW and W never idle, cycles per write over AW handshakes 20 to 380 | the pass rate for full lines (test limit 2.10 cycles), two thirds of it for partial strobes (3 cycles) | 2.03 cycles full-line, 2.52 cycles partial (seed 1) | `make test` (`write_hit_stream_rate`) |
| reads of one ARID served from the ID wait buffer after its miss returns, spacing of the first R beats of the 5th to 37th hits, memory latency 150 cycles | one read per two cycles, the pass rate (test limit 2.15 cycles) | 2.00 cycles | `make test` (`wait_buffer_read_rate`) |
| distinct banks holding writes when a controller queue starts a drain, search on against off, 16 requesters, write-heavy, footprint four times the slice, die-model peers at 624 write-backs per peer every 10,000 cycles | at least 20% more | 39.16 against 29.94, +30.8% (the top-level `search_bank_spread`, with the top-level testbench's own hint generators: 36.32 against 29.77, +22.0%, and +21.1% to +21.6% on seeds 2 to 4) | `make test` (`bank_spread`) |
| same, 2 MiB build | at least 20% more | 39.19 against 29.93, +30.9% (a controller queue was full for 1 and 3 cycles on two channels in the half with the search off), measured before the tracker check, the data array's buffer read and the write-back buffer lookup were changed for timing, not run since | `make bank_full` |
| hit rate, search on against off (reads and partial writes) | within 1 point | 25.09% against 24.88% (256 KiB), 25.06% against 24.98% (2 MiB, before the timing changes) | `make test`, `make bank_full` |
| tracker, hash and search logic, share of standard-cell area excluding macros, 2 MiB build | at most 4% | 4.87%, missed (1,003.7 of 20,611.9 um2: `cml_blp` 239.1 and its sweep 26.8, `cml_repl_search` 234.6, four lane hashes 49.7 each, set hash 22.7, the CTRL, SWEEP and hash-mask registers in `cml_csr_bank` 239.0, the lane selection and pass length in `cml_tag_lanes` 42.9) | `make synth` |
| worst setup slack at 400 MHz, 2 MiB build | at least 0 | +584.3 ps, no failing path | `make synth` |
| layout of the 256 KiB build, unit by unit, WC and BC corners | every net routed, no DRC violation, no negative setup or hold slack | see the layout table | `make pnr` |
| synthesized 256 KiB netlist in Icarus from X | passes, control outputs known after reset | passes. An earlier run checked 1,183 cycles, 122 R beats and 26 B responses, 29 fills and 15 write-backs, with every valid and ready output, `o_hint_valid`, `o_irq` and `o_pready` known from the first reset edge. The last run passed on the RTL before the data array's buffer read register and the write-back buffer lookup change, not on the final RTL | `make netlist` |
| synthesized netlist of the memory controller in Icarus from X | passes, control outputs known after reset | passes: 1,901 cycles, 64 and 63 R beats and 15 and 16 B responses checked on the two ports, 30 bank clears, every control output known in every cycle from the first reset edge; on the netlist of `make mc_synth` for the RTL before the write queue's retiming | `make netlist` |
| formal proofs | proved, or bounded with the depth stated | 20 of 20 tasks pass: every property proved unbounded except those of `cml_req_in`, bounded at depth 12; 46 s on 8 jobs in the CI run below | `make formal` |
| line and branch coverage of the RTL, cover points of the test plan | at least 90%, every point | 100% of lines and branches with the written exclusions, 36 of 36 cover points (310 s in the CI run below) | `make coverage` |
| mutants | every row killed, at most two waived per block | 66 rows: 62 killed, 0 survived, 4 waived (M08 and M37 of the slice, M40 and M59 of the controller); 266 s in the CI run below | `make mutants` |
| victims checked against the reference model | every victim | 487 to 7,039 per random top-level run, 139,153 in `bank_spread` with 97,724 hint banks and write-backs, and 1,112,519 in the 2 MiB `bank_spread` with 781,954 hint banks and write-backs | `make test`, `make bank_full` |
| fill bandwidth, read misses with distinct IDs, memory latency 52 cycles (130 ns), the two beats of each fill returned back to back | slave R busy in at least 90% of the steady window (28.8 bytes a cycle of the channel's 32), the specification's sizing of the 32 trackers for 12.8 GB/s | 100.0% busy, 32.00 bytes a cycle (12.80 GB/s), no cycle without a free tracker (24.26 bytes a cycle and 144 such cycles before the early return) | `make test` (`miss_stream_bandwidth_ids`) |
| idle read miss, AR handshake to the first R beat and to RLAST, memory latency 52 cycles | none stated | 66 and 67 cycles (170 ns to RLAST); 68 and 69 cycles (175 ns) before the early return | `make test` (`miss_stream_bandwidth_ids`) |
| fill bandwidth, read misses with random IDs, memory latency 52 cycles | no limit | 27.85 bytes a cycle (11.14 GB/s); 23.31 before the early return | `make test` (`miss_stream_bandwidth`) |
| write-back throughput, eviction-heavy traffic | none stated | 5.65 GB/s (14.12 bytes a cycle) | `make test` (`eviction_heavy`) |
| CI, `bash .ci/run` on a clean clone with an empty HOME, 8 cores, both blocks | at most 30 minutes | 19 min 40 s, exit 0, 270 passed, no known-issue test left, the longest build 401 s; coverage 310 s (slice only), mutants 266 s (62 killed, 4 waived, both blocks), formal 46 s (20 proved). The machine ran simulations of two cores beside it and no layout or synthesis. A 2-core machine was not measured | `.ci/run` |

The bank figure depends on how the fifteen peer slices write, which the specification does
not give. On the die of the specification the sixteen slices are copies of one build, so the
target runs use die-model peers: with the slice's search enabled, each peer picks its victim's
bank by the search rule from a set of dirty candidates drawn from the slice's own measured mix,
against its own view of the tracker built from the hints it would receive, and with the search
disabled each peer takes a random bank. The peer rate of the target runs is 624 write-backs per
peer every 10,000 cycles, the highest rate at which no controller queue is ever full. The test
plan (section Peer write rate) gives the rule and why the rate of sixteen identical slices
cannot be used. `make bank_rates` measures both peer models at other rates on the 256 KiB
build, with the search on and off, each with the slice's own write-back rate in the same run.
The last row of each table is the highest peer rate with no full controller queue, found by
the fixed search of the test plan. The slice's own rate (about 1,770) is above the 1,333 hints
per peer that the two peer inputs carry, so no row is run there. The tables were measured
before the tracker check, the data array's buffer read and the write-back buffer lookup were
changed for timing, and `make bank_rates` has not been run since.

Die-model peers (every peer runs the search when the slice does):

| peer write-backs per peer every 10,000 cycles | own write-backs every 10,000 cycles, on / off | banks at a drain start, on / off | gain | hit rate on / off | controller queue full (cycles) |
|---|---|---|---|---|---|
| 0 | 1,768 / 1,498 | 38.80 / 29.89 | +29.8% | 25.04% / 24.88% | 0 |
| 40 | 1,767 / 1,498 | 39.02 / 29.92 | +30.4% | 25.08% / 24.88% | 0 |
| 100 | 1,770 / 1,498 | 39.16 / 29.86 | +31.2% | 25.00% / 24.88% | 0 |
| 200 | 1,769 / 1,498 | 39.29 / 29.98 | +31.1% | 25.00% / 24.88% | 0 |
| 624 | 1,765 / 1,498 | 39.16 / 29.95 | +30.7% | 25.12% / 24.88% | 0 |

Random peers (one slice with the search among fifteen without it):

| peer write-backs per peer every 10,000 cycles | own write-backs every 10,000 cycles, on / off | banks at a drain start, on / off | gain | hit rate on / off | controller queue full (cycles) |
|---|---|---|---|---|---|
| 0 | 1,768 / 1,498 | 38.80 / 29.89 | +29.8% | 25.04% / 24.88% | 0 |
| 40 | 1,772 / 1,498 | 36.21 / 29.87 | +21.2% | 24.95% / 24.88% | 0 |
| 100 | 1,776 / 1,498 | 34.29 / 29.85 | +14.9% | 25.03% / 24.88% | 0 |
| 200 | 1,782 / 1,498 | 32.91 / 29.89 | +10.1% | 24.88% / 24.88% | 0 |
| 676 | 1,779 / 1,498 | 31.17 / 29.94 | +4.1% | 25.01% / 24.88% | 0 |

### Layout

The 256 KiB build synthesizes to 145,576 cells in `make netlist`, more than the 40,000 cells
past which the specification allows a layout unit by unit. `make pnr` therefore lays out each
of the seven units that `cml_llc` instantiates as its own design: `cml_req_in`,
`cml_tag_pipe`, `cml_mshr`, `cml_data`, `cml_wbq`, `cml_csr` and `cml_blp`. Every run reads
`syn/config.mk` with `CML_SIZE=layout` and `CML_UNIT` naming the unit, the same source list
and define, and `syn/constraints.sdc`. Each unit also reads its own files in `syn/units`:
its settings (`<unit>.mk`), the maximum delays of its ports to other units
(`<unit>_ports.tcl`) and, for `cml_data` and `cml_tag_pipe`, the places of its RAM tiles
(`<unit>_macros.tcl`). Once every unit passes, the slice is assembled from the units' kept
abstracts (see below).

#### Port budgets

The port delays stand for flops of the neighbouring units. A port to one of the slice's own
pins keeps the stated budget below. A port between two units gets a maximum delay on each side
from `syn/units/<unit>_ports.tcl`, chosen so that the driver's output delay and the receiver's
input delay add up to the period plus a wire allowance of 150 ps. The time the driver may
take to its pin (the period less its output delay), 150 ps of top-level wire and the time the
receiver may take from its pin (the period less its input delay) then fill exactly one period,
so two units that pass their own checks also meet the period between them, given the wire.

| port delay | value | stands for |
|---|---|---|
| input or output, maximum, to a slice pin | 500 ps | logic of the block outside the slice |
| input, maximum, from another unit | from `<unit>_ports.tcl` | the driver's share of the period and 150 ps of wire |
| output, maximum, to another unit | from `<unit>_ports.tcl` | the receiver's share of the period |
| input, minimum | 20 ps | the hold time that the neighbour's output check guarantees |
| output, minimum | -20 ps | 20 ps of hold at the receiving flop |

`make pnr_budgets` writes the files. It synthesizes every unit of the 256 KiB build with the
flow and times each one alone at the slow corner with an ideal clock. For every port bus it
takes the worst delay from a register or macro to an output, from an input to a register or
macro with its setup time, and from an input through logic alone to an output. A path
between units can cross three units, for example the tracker lookup from `cml_tag_pipe`
through `cml_mshr` and back into `cml_tag_pipe`, and on to `cml_wbq`. Each unit's share of a
path gets 50 ps added and is then multiplied by the largest factor with which every path
between units fits the period with 150 ps for each wire. Each boundary is then placed midway
between the earliest time its driver can meet and the latest time its receiver can accept,
which shares the rest of the slack between the two sides. We derived the budgets from the
units of the 256 KiB build, which is what `make pnr` lays out, rather than from `make synth`
on the 2 MiB build, whose arrays and address widths differ.

The committed files were generated with a factor of 1.14 from the RTL before the tracker check
answer, the write data buffer read and the write-back buffer lookup were registered or
shortened, and `make pnr_budgets` has not been run since. Those changes only turn ports into
flop inputs or outputs or shorten logic behind them, so each unit now meets the old budgets
more easily, and every driver and receiver pair still adds up to 2,650 ps. A new run would
give every unit a new file and make every row stale.

Before clock tree synthesis the port delays are timed against `core_clock` at the clock port,
where the ideal clock adds nothing. After it, `syn/post_cts.tcl` issues them again with
`-reference_pin` on the register clock pin whose clock arrival at the slow corner is the
median of the unit, and the SDC that the flow writes after each stage carries them to routing
and sign-off. OpenSTA takes the arrival of the reference pin at each corner, so no port check
carries the corner spread of the insertion delay. The reference stands for a top-level tree
that delivers the clock to each unit aligned with its neighbours, which the assembly has to
check. The sign-off timing fails when a port delay has lost its reference.

#### Unit settings

| unit | setting | reason |
|---|---|---|
| every unit | setup repair aims at 100 ps of slack (`SETUP_SLACK_MARGIN` in `syn/config.mk`) | the flow repairs timing up to global route but not after detailed route, which slowed paths that global route left just met by up to 88 ps |
| every unit | hold repair leaves 20 ps (`HOLD_SLACK_MARGIN`) | the routed tree with extracted parasitics comes out faster than the estimate that repair works from |
| every unit | `i_clk` held to the middle tenth of the bottom edge (`syn/io_pins.tcl`) | the pin placer put it in a die corner, 475 ps of wire ahead of the tree of `cml_data` |
| `cml_data` | utilization 70% instead of 45% | at 45% the die was about 500 um a side and the register tree 817 ps deep at the slow corner |
| `cml_data` | RAM tiles on the site grid in two rows, the lower row's clock pins facing up and the upper row mirrored, bank 0 on the left (`syn/units/cml_data_macros.tcl`), a row halo of 3 um, detailed placement reach of 200 um | every pin of a tile is on its left edge, and the flow's own placement left the upper row's clock pins against the die edge, where no clock buffer fits; a narrower halo left row fragments in the gaps between tiles |
| `cml_data` | at most two macros within 60 um per clock leaf buffer, clock buffers every 80 um, a second hold-only repair after clock tree synthesis | a leaf buffer across the die from its tiles made most of the hold violations |
| `cml_tag_pipe` | utilization 30% instead of 40%, port pins three tracks apart instead of one, a halo of 5 um around the macros, RAM tiles in the corners of the core with their pin edges facing the cells (`syn/units/cml_tag_pipe_macros.tcl`) | 523 pins on the 84 um pin edge of each tag tile made router violations in a narrow channel between two tiles |
| `cml_csr`, `cml_blp` | utilization 20% | their pin count, not their cells, sets the edge length |
| `cml_blp` | the resizer may add buffers up to half of the instances instead of a fifth (`syn/buffer_limit.tcl`) | hold repair of its 256 tracker outputs with the 20 ps margin reached the default limit |

Before hold repair after clock tree synthesis, `syn/post_cts.tcl` prints the clock latency of
the tree at both corners and counts the endpoints with a hold violation by where their worst
path starts and ends (port, macro or register), and after it the hold buffers that it inserted.

#### Results record and the assembly

`make pnr` writes one row per unit that it laid out into `syn/pnr_results.tsv`, a generated
file that is committed, as soon as the unit is done. A row holds the figures of the sign-off
report and a hash of every file that the unit's layout read: the RTL files that the unit
elaborates, `cml_pkg` among them, `syn/config.mk`, the SDC, the Tcl helpers in `syn/`,
`scripts/pnr_signoff.tcl` and the unit's own files in `syn/units`. `make pnr_status`
prints every row and marks it stale when its hash differs from that of the present files. A
stale row does not pass. Without `UNITS`, `make pnr` lays out only the units that have no
passing row for their present files, longest first, and `make pnr UNITS="cml_csr cml_wbq"`
lays out the named units in any case.

A unit that passes also leaves its abstract and its WC and BC timing models, written by the
flow from the routed database, in `syn/pnr_results` (`<unit>.lef.gz`, `<unit>_WC.lib.gz`,
`<unit>_BC.lib.gz`). These are generated files. The first line of each names `make pnr` as its
generator and the sources hash of the unit's row. Once every unit has a passing row,
`make pnr` assembles the slice with the flow's hierarchical mode from these kept files, so a
unit laid out in an earlier session is not laid out again, and a kept file whose hash is not
that of its row fails the assembly. The assembly lays out `cml_llc` with the units as hard
macros, checked by the same sign-off script, and times the paths between units through the
units' own models. `scripts/pnr_between.tcl` reports the worst setup and hold slack between
every pair of units at both corners. With a unit that has no passing row, `make pnr` stops
before the assembly and fails. `PNR_ASSEMBLY=0` stops after the units.

The units' GDS is not kept, because a routed unit's GDS is several megabytes. The merged GDS
of the assembly therefore holds the units' cells empty unless the units were laid out in the
same build folder, as it holds the RAM macros' cells. The assembly checks timing, router DRC
and connectivity (every net routed), not a full-chip GDS.

Detailed route takes 11 to 15 GB for `cml_req_in`, `cml_mshr`, `cml_data` and `cml_tag_pipe`,
so on a machine of 23 GB only one of them can be in detailed route at a time
(`PNR_ROUTES=1`), and a smaller unit beside it. The kernel killed a layout of `cml_data` when
two of them were.

#### Results

The rows of `syn/pnr_results.tsv` (`make pnr_status`), slack in ps at sign-off unless the
stage says otherwise. Every unit was laid out in this run on its present files with the
settings above, `NUM_CORES` 2 to 5 per unit, at most one of the four large units in detailed
route, on a machine shared with simulations and a controller synthesis.

| unit | stage reached | cells | WC setup | WC hold | BC setup | BC hold | router DRC | unrouted nets | result |
|---|---|---|---|---|---|---|---|---|---|
| `cml_tag_pipe` | signed off | 18,190 and 4 macros | +38.9 | 0.0 | +60.9 | 0.0 | 0 | 0 | passes, 62.6 minutes, 14.9 GB |
| `cml_wbq` | signed off | 16,430 and 14 macros | +67.0 | +56.3 | +170.1 | +15.1 | 0 | 0 | passes, 89.5 minutes, 6.5 GB |
| `cml_csr` | signed off | 3,942 | +244.9 | +32.0 | +350.9 | +23.4 | 0 | 0 | passes, 20.4 minutes |
| `cml_blp` | signed off | 2,120 | +461.4 | +59.0 | +542.8 | +27.9 | 0 | 0 | passes, 16.1 minutes |
| `cml_mshr` | signed off | 35,482 | +47.9 | +56.4 | +206.9 | +31.8 | 0 | 0 | passes, 154.4 minutes, 11.6 GB |
| `cml_data` | global route, then stopped at the end of the session | | -307.9 after global route | | | | | | fails: `i_fill` to `o_fill_ready`, 1,334 hold buffers after clock tree synthesis |
| `cml_req_in` | signed off | 36,471 | -25.0 | +57.1 | +214.4 | +34.6 | 0 | 0 | fails: `i_wdb_rd_idx` to `o_wdb_rd_data`, 65.7 minutes, 12.0 GB |

The hold slack of 0.0 ps in `cml_tag_pipe` is a feed-through with no cell on it
(`i_mshr_alloc_idx` to `o_op`), whose 20 ps minimum input delay exactly meets the 20 ps that
the output's minimum delay asks, so it is met and not negative. The figures after global
route are the flow's own report with global-route parasitics, not part of the `make pnr`
report, and the row of the unit stopped there holds no slack.

`cml_data` now misses on `o_fill_ready`: `i_fill` arrives at 1,245 ps, the ready must leave by
1,708 ps, and the path between runs through the early-return place compare and the ready
logic, with about 200 ps of wire buffers from the input pins. It had 60.0 ps of slack as
synthesized alone and -1.7 ps after global route in an earlier layout of the RTL before the
buffer-read register. `cml_req_in` misses at sign-off on the write data buffer read, a mux
of 256 bits from `i_wdb_rd_idx` that crosses the unit between its input and output budgets
(-40.1 ps after global route, 92.5 ps of slack as synthesized alone). Both need a register on the
path in the RTL (the port-budget row of the known issues). The assembly has not run, because
these units have no passing row.

#### Memory controller

`make pnr` also lays out the memory controller unit by unit, with the slice's rules, through
`scripts/pnr.sh` and `scripts/pnr_report.py` run for the block `mc`. Every run reads
`syn/mc/config.mk` with `CML_UNIT` naming the unit, the
source list `rtl/cml_mc.f` and `syn/mc/constraints.sdc`, which sets the port delays through the
slice's `syn/io_budget.tcl`. The reference pin, the clock pin, the buffer limit and the sign-off
script are the slice's files, because nothing in them differs for the controller. Each unit's
own settings and port budgets are in `syn/mc/units`, and its row in `syn/mc/pnr_results.tsv`
with the same columns, hash rule and kept abstracts (`syn/mc/pnr_results/`) as the slice's.
The host and DFI units, which `cml_mc` instantiates once per subchannel, are laid out once with
`SUBCH_ID` 0. The other value changes only a constant compare in the host and a select of the
device mark in the DFI unit. No assembly is built for the controller, so the paths between its
units are checked by the port budgets only.

The units and their cells as synthesized alone by the flow (`make mc_pnr_budgets`, Yosys
statistics, macros apart):

| unit | cells | RAM tiles | past 40,000 cells |
|---|---|---|---|
| `cml_mc_wrq` | 135,883 | 24 | yes |
| `cml_mc_sched` | 41,429 | 0 | yes |
| `cml_mc_dfi` | 40,426 | 0 | yes |
| `cml_mc_rdq` | 40,260 | 0 | yes |
| `cml_mc_host` | 22,552 | 12 | no |
| `cml_mc_csr` | 17,827 | 0 | no |
| `cml_mc_scrub` | 7,045 | 0 | no |
| `cml_mc_clear_merge` | 92 | 0 | no |

Every unit is laid out at its full size. The write queue is more than three times the 40,000
cells past which the specification allows a reduced size. A reduced size would be a define
that selects queues of 16 entries for the write and read queues and keeps every kind of their
logic, with the drain marks' reset values and their register field scaled to it; the RTL has
no such define yet. The scheduler and the DFI unit have no size parameter that leaves their
per-bank timers, refresh management or ECC whole, and they pass the limit by 3.6% and 1.1%.

The budget generator takes the top module's own logic between units (the write queue look-up
from the host and the scrub, the read beats to the scrub) as 50 ps on the path. The committed
budget files were generated from an earlier RTL of the write queue, on which it found no
budget that fits: every unit's delay would have to shrink to 0.69 of its synthesized value, on
the path from the write queue's pick through the scheduler's bank events and back. The files
are written with that factor, so a unit on that path cannot pass its checks with them.
`make mc_pnr_budgets` has not been run on the present RTL.

What was run, with 2 threads:

| unit | stage reached | WC setup | WC hold | BC setup | BC hold | router DRC | unrouted nets | result |
|---|---|---|---|---|---|---|---|---|
| `cml_mc_clear_merge` | signed off, 114 cells | +965.5 ps | +36.6 ps | +1,099.2 ps | +29.3 ps | 0 | 0 | passes, 2.3 minutes |
| `cml_mc_scrub` | placement | +429.5 ps after placement | | | | | | not routed |
| `cml_mc_csr` | placement | +142.9 ps after placement | | | | | | not routed |
| `cml_mc_host` | placement | -31.9 ps after placement | | | | | | not routed |
| the others | not started | | | | | | | |

The slack after placement is the flow's own report with an ideal clock and placement
parasitics, not part of the `make pnr` report. The units are laid out two at a time with four
threads each by `make mc_pnr PNR_JOBS=2 NUM_CORES=4`.

## DDR5 memory controller

`cml_mc` drives one DDR5 channel of two independent 32-bit subchannels with 8 check bits each
(x4 devices, one rank per subchannel) at DDR5-3200, over two DFI 5.0 interfaces at a 1:4
frequency ratio. It answers the slices' fills and write-backs on two AXI4 slave ports, one per
subchannel, and sends the slices the bank clear that their trackers take. Its specification is
`doc/mc_interface.rst`, its microarchitecture `doc/mc_microarchitecture.rst`, its design review
`doc/mc_design_review.rst` and its tests `doc/mc_test_plan.rst`.

```
   AXI4 s0 (subchannel 0)     AXI4 s1 (subchannel 1)          APB
        |                          |                           |
  +-----v-------+            +-----v-------+             +-----v------+
  | cml_mc_host |            | cml_mc_host |             | cml_mc_csr |--> o_irq
  | map, checks,|            | map, checks,|             | timing, map|
  | return buf  |            | return buf  |             | sw commands|
  +--+-------+--+            +--+-------+--+             +------------+
     |       |                  |       |
  +--v---+ +-v----+          +--v---+ +-v----+
  | rdq  | | wrq  |--clear   | rdq  | | wrq  |--clear --> cml_mc_clear_merge --> o_clear
  | 32   | | 48   |          | 32   | | 48   |
  +--+---+ +-+----+          +--+---+ +-+----+
  +--v-------v---+           +--v-------v---+
  | cml_mc_sched |           | cml_mc_sched |
  +------+-------+           +------+-------+
  +------v-------+           +------v-------+
  | cml_mc_dfi   |           | cml_mc_dfi   |
  | RS(10,8) ecc |           | RS(10,8) ecc |
  +------+-------+           +------+-------+
       DFI 0                      DFI 1
```

Built and tested in this release:

- AXI4 slaves with 46-bit addresses, 256-bit data, 9-bit IDs and poison per 64-bit word on
  WUSER and RUSER. The slice's shapes, DECERR for another channel or subchannel, SLVERR for
  PA[45:37] set and for every other shape, with the right beat count.
- The slice's XOR bank hash as the address map, with a check that the map is one-to-one.
- Read queue of 32 entries per subchannel (one kept for read-modify-write reads and one for
  scrub reads), with an age matrix, same-ID order and row-hit flags.
- Write queue of 48 entries per subchannel with its data on RAM tiles, read-after-write
  forwarding with a count of the reads that will copy each entry, merging, partial writes by
  read-modify-write, and per-bank pending counts that make the bank clears.
- Scheduler per subchannel with every rule of the specification's timing table, FR-FCFS with
  an age limit, adaptive page policy, write drain at 40 and 8 entries that also ends on the age
  limit, REFab with up to four postponed, the two-clock command reservation across the cycle
  boundary, sixteen return lines, and the software command slot.
- Refresh management: a rolling accumulated ACT count per bank, RFMsb or RFMab at RAAIMT, ACTs
  held at RAAMMT until an RFM, and the PRAC alert back-off with its RFMs before the deadline.
- DFI unit per subchannel with the command encoding on four phases, write data at the PHY write
  latency, read enables and capture, the DFI init handshake, PHY-update requests granted with
  banks closed and commands held, and controller updates in refresh gaps. A refresh owed at its
  limit and an RFM owed by a back-off issue before a grant.
- RS(10,8) chipkill code over GF(2^8) per 64-bit word: every single-device error is corrected, a
  marked device is decoded as an erasure so that an error on it together with an error on one
  other device is detected, and a poisoned word is stored with a fixed pattern in its check
  symbols and told apart from a detected error.
- Patrol scrub over a programmed range of both subchannels at a programmed rate and the lowest
  priority, write-back of corrected lines, demand write-back, and the cancel of a write-back by
  a host write to its line.
- Registers for timing, map masks, watermarks, age limit, refresh, modes, DFI reset and init,
  software commands (MRW, MRR with its data, MPC, PREab, REFab, NOP), device marks set by
  software or at a corrected-count threshold, the first corrected and first uncorrectable
  event with address, device and syndrome, saturating counts (per device too), RFM, back-off,
  update and scrub settings and counts, and the interrupt.

The system test (`sys` lines of `dv/tests.list`, `dv/sys/`) runs the slice's 256 KiB build with
this controller on its master port, split by subchannel in the testbench, with two subchannel
models, the controller's clears on the slice's clear input for its channel, and the slice's
reference model, victim monitor and hint checks.

Measured results, from `make test` on the final RTL (PHY read latency 16 nCK unless stated):

| figure | target | measured | test |
|---|---|---|---|
| idle read of a closed bank, AR handshake to ACT on DFI | at most 3 cycles | 3 cycles | `idle_read_latency` |
| idle read, last read data phase on DFI to first R beat | at most 3 cycles | 2 cycles | `idle_read_latency` |
| R busy, one port, row-hit streaming reads | at least 85% | 92.76% | `stream_read_busy` |
| R busy, row-hit streaming at the largest PHY read latency (64 nCK) | at least 85% | 85.94% | `mc5_stream_max_phy_latency` |
| R busy, random 64-byte reads over 32 banks | at least 70% | 90.34% | `random_read_busy` |
| DRAM data bus busy, random 2:1 read/write mix on both ports | at least 60% | 77.90% and 77.50% | `mixed_bus_busy` |
| longest read wait during drains | the specification's bound, 2,200 cycles | 655 cycles | `drain_read_wait` |
| longest read wait under a continuous write stream | the specification's bound | 592 cycles | `mc3_write_stream_read_bound` |
| longest read wait during a partial write under heavy scrub | the specification's bound | 183 cycles | `mc10_scrub_rmw` |
| longest read wait, random reads and writes at AGE_LIMIT 16, 32 and 128 | the specification's bound, 1,556, 1,720 and 1,816 cycles | 284, 335 and 381 cycles | `age_random` |
| longest read wait, random reads and writes with long row timings (tRCD 37, tRP 55, tRAS 101, tRC 156, tFAW 128, tRFC 835, CL 58, CWL 56 nCK) | the specification's bound, 4,389 cycles | 902 cycles | `long_timing_random` |
| wait of a forwarded read past its age limit whose merge read shares its bank with a later read of its ID | the specification's bound, 1,720 cycles at AGE_LIMIT 32 | 173 cycles | `age_forward_merge` |
| longest read wait with a read served from the third of three partial writes to a bank under a row-hit stream | the specification's bound, 2,200 cycles at AGE_LIMIT 512 and 2,712 at 1,024 | 605 and 1,102 cycles | `forward_merge_behind_hits` |
| longest read wait, partial writes read back after their B and back-to-back partial writes and reads | the specification's bound, 2,200 cycles | 216 cycles | `partial_writes` |
| wait of a read served from the youngest of 48 partial writes in one bank, with reads of the 47 older entries after it (AGE_LIMIT 16) | the specification's bound, 1,556 cycles, and 3,529 with tRCD 40, tRP 60, tRAS 190 and tRC 250 | 467 and 174 cycles (longest read 609 and 1,899) | `merge_order_bound` |
| longest read wait, random partial writes and forwarded reads in random, young-first and old-first order | the specification's bound at AGE_LIMIT 16, 32 and 512, and with long rows at 16 and 32 | 688, 707 and 1,003 cycles, 2,024 and 1,946 with long rows (bounds 1,556, 1,720, 2,200, 3,529 and 3,545) | `merge_random` |
| longest read wait, adversarial cases of reads served from partial writes (chains, second readers, same-ID chains, full-queue drains, both ports, refreshes at the postponement limit with tREFI 1,560 nCK) | the specification's bound | 629 of 1,556 (2,417 of 6,079 at AGE_LIMIT 4,095), 591, 609, 609, 1,848 of 3,529 and 2,396 of 4,546 cycles (6 REFab in the last wait) | `merge_break_*` |
| wait of a read served from a partial write behind 27 merge reads, each with a younger read of its bank sent into the gap before it | the specification's bound, 1,556 cycles, and 3,529 with long rows | at most 540 and 1,220 cycles, 28.5 cycles from merge RD to merge RD on average with long rows | `merge_gap_banks` |
| merge RD to last R beat of a read served from a partial write, with the copy path full | within the bound's last term, 226 cycles | 65 to 68 cycles; the whole wait 661 of 1,556 and 1,952 of 3,529 cycles | `merge_gap_tail` |
| refreshes owed at most, also across PHY updates at the limit | 4 | 4 | `refresh_postpone`, `mc9_update_limits` |
| PHY update, request to acknowledge | the specification's bound, 261 cycles (380 with PRAC) | 22 cycles (147 with PRAC, at the refresh limit) | `dfi_updates`, `mc9_update_limits` |
| RAA of the hammered bank | at most RAAMMT (40 in the test) | 40 | `rfm_hammer` |
| PRAC alert to the last back-off RFM | within the window of the specification | 27 cycles | `backoff_drain` |
| R busy to other banks while one row is hammered | none stated | 8.0% (RFMsb) and 7.0% (RFMab) of cycles, with every RFM forced | `rfm_hammer` |
| scrub, longest gap between two visits of a line | the pass period plus the read's delay | 4,179 cycles, pass period 4,000 | `scrub_patrol` |
| poisoned word with one more single-symbol error decoded as a correction, unmarked | 9 of 255 (3.53%) in the specification | 3.23% and 3.39% (8,192 words each); 90 of 2,550 in the unit test | `mc6_poison_rate`, unit `cml_mc_ecc_tb` |
| poisoned word with an error on the marked device, poison lost | none | 0 | `mc6_poison_rate` |
| error on the marked device plus one other device, not flagged | none | 0 at the top, 0 of 5,875,200 in the unit test | `mc8_marked_plus_one`, unit `cml_mc_ecc_tb` |
| two-device errors miscorrected, unmarked | 8 of 255 per pair (3.14%) in the specification | 3.59% and 3.39% (8,192 words each); 91,800 of 2,926,125 in the unit test | `two_device_rate`, unit `cml_mc_ecc_tb` |
| scrub write-back raced by host writes | the host's data survives | 8 of 8 directed rounds cancelled, random phases clean | `mc1_scrub_write_race` |
| worst setup slack at 400 MHz, slow corner, before placement | at least 0 | +64.0 ps, total negative slack 0 | `make mc_synth` |
| standard-cell area, macros excluded | none stated | 73,982.5 um2: write queues 34,772.2, schedulers 10,170.7, DFI units 10,161.5, read queues 9,834.5, host units 5,674.4, registers 2,279.6, scrub 1,063.3, clear merge 13.8 (two instances of each per-subchannel unit), and 4,450.3 um2 of RAM tiles (write queues 2,966.9, host units 1,483.4) | `make mc_synth` |

The rate tests pass when the measured rate lies within four standard deviations of the
specification's.

The controller's protocol model (`make model`, `dv/model/cml_mc_msg.m`) found no error in
4,102,458 states (73 s). While the units were written, the plan of the unit boundaries was
worked through by a review that had no part in it and read no RTL. Its fourteen findings (rows
MC11 to MC24 of the design review) were fixed in the RTL or the specification.

## Release state

This is not release 1.0, because the specification asks a release to pass `make pnr`, and it
does not. Of the slice's units, `cml_tag_pipe`, `cml_mshr`, `cml_wbq`, `cml_csr` and `cml_blp`
pass with their present files, `cml_req_in` misses at sign-off and `cml_data` after global route, and the
assembly has not run (see the layout section). Of the memory
controller's units only `cml_mc_clear_merge` passes. `make synth` fails on the area share of
the tracker, hash and search (4.87% against 4%).
The other parts of a release are in place for the slice. Every feature of the specification is
implemented, including the early return of read misses, and the proofs, the mutants, the
victim checks and the tests pass on the final RTL. No hang and no undetected data corruption is
known. The known loss of data is the detected one of a tag uncorrectable error in a DIRTY way,
which SECDED cannot correct and which is reported through the error log and the interrupt.
Besides the layout, the area share and the bank gain with random peers above about 40
write-backs per peer are missed and listed in the known issues. The die-model bank figure and
the fill bandwidth are met.

The memory controller has no release. Every feature of its architecture is built, wired into
`cml_mc` and tested at the top level, its synthesized netlist runs a top-level test in
`make netlist`, and the system test with the slice runs in CI. It meets 400 MHz in
`make mc_synth` before placement, but has no coverage figure, no proof and no passing layout,
and the known issues list what else is open.

## Known issues

Missed targets, open items and weaknesses found by tests, models, reviews of the code or
reasoning. The tag error row is a loss of data that is detected and reported, as SECDED allows.
None of the rows is a hang.

| test or item | reason |
|---|---|
| area share | Missed at 4.87% in `make synth` on the final RTL (1,003.7 of 20,611.9 um2), 179.2 um2 above the 4% target. The count covers every module that serves only the tracker, the hash and the search: `cml_blp` with its sweep, `cml_repl_search` with its hashes, the CTRL, SWEEP and hash-mask registers with their write and read-back (`cml_csr_bank`, 239.0 um2 in this run) and the lane selection with the pass length (`cml_tag_lanes`, 42.9 um2). Outside the count are the victim move in `cml_repl` and one bit of the pass step counter. Its 619 flops (225.6 um2) are all fixed by the specification: 256 tracker bits, a 1-bit CTRL, a 16-bit SWEEP and eight 34-bit hash masks, none of them reserved. Trials, each module synthesized alone with the flow's settings: a bank hash over pairs of address bits with shared XORs (net +2 um2), the reset folded into each register's enable in `cml_csr_bank` (+13 um2), and each row of the tracker lookup in a module of its own (-27 um2 for the four lanes). The last was not applied, because it changes `cml_tag_pipe`, whose layout passed in this run, and would not reach 4% alone. The rest of the gap needs a smaller tracker, search or hash, which is an architecture change. Runs of unchanged RTL have differed by up to 30 um2 in one module (`cml_csr_bank` gave 218.2 um2 before and 239.0 now with the same RTL), and the data array's new port register adds 576 flops to the total. |
| bank figure with random peers | With die-model peers, the target case, the gain is +29.8% to +31.2% at every rate of `make bank_rates` and above +20% at every rate its search tried (+29.8% at 999). With random peers, one slice with the search among fifteen without it, the +20% target is met at 40 write-backs per peer (+21.2%) and missed from some rate between 40 and 100 upward: +14.9% at 100, +10.1% at 200 and +4.1% at 676 in `make bank_rates`, and +6.95% at 333 and +2.41% at 999 in its search. The gain then comes from the slice's own share of each queue, which shrinks as the peers write more. |
| layout | `make pnr` does not pass. `cml_tag_pipe`, `cml_mshr`, `cml_wbq`, `cml_csr` and `cml_blp` pass with their present files (rows and abstracts committed). `cml_data` misses by -307.9 ps after global route on `i_fill` to `o_fill_ready`, stopped there at the end of a session, as its row says. `cml_req_in` was laid out to sign-off on its present RTL, with the next-entry picks of the issue stage: every net routed, no DRC violation, hold met, and -25.0 ps of setup slack at WC on `i_wdb_rd_idx` to `o_wdb_rd_data`, a path that the issue stage change does not touch (-22.8 ps after global route on the RTL before it). No ECO or metal-change script was used for any layout, so none is kept. For the tracker check, the write-back buffer lookup and the data array's buffer read, this was the first layout after their fixes in the RTL; the two remaining misses need registers of their own. The assembly has never run. The controller's layout is its own row below. |
| port budgets between units | The budgets come from the units as synthesized and timed alone with no wires. Each unit's share of a path gets 50 ps and is then multiplied by 1.14, the largest factor with which every path between units fits the period with 150 ps per wire (`make pnr_budgets`). They were generated before the tracker check answer, the data array's buffer read and the write-back buffer lookup were registered or shortened, and not generated again, so they hold the old split of each path. Against them, as synthesized alone, the thinnest paths left are `o_fill_ready` of `cml_data` (60.0 ps), `o_op_valid` (72.0 ps) and `o_resv_mask` (79.1 ps, the T1 lookup from `cml_tag_pipe`) of `cml_mshr`, `o_wdb_rd_data` of `cml_req_in` (92.5 ps) and `o_cam_hit` of `cml_wbq` (170.0 ps), where layout has lost 90 to 200 ps before. If they miss after layout, a register on them in the RTL is the fix, not a wider budget. The minimum delays are not derived, so 20 ps stands for every neighbour, while a RAM tile needs 50 ps of hold at its data pins. In `cml_wbq` most hold violations after clock tree synthesis run from an input port into a tile data pin, and repair inserts hundreds of buffers there. A register on those ports would cost 294 flops and a cycle on landing and forwarding and still need hold buffers, so it was not added. |
| reference pin on outputs | OpenSTA takes the reference pin's late arrival on setup paths and its early arrival on hold paths. For an output that is the optimistic side of the capture edge, by the spread between the pin's early and late arrival within one corner (12.0 ps at WC and 6.9 ps at BC after clock tree synthesis in `cml_csr`). The 20 ps hold margin of the repair covers it for hold, and for setup it is not modelled. |
| layout results record | The hash in `syn/pnr_results.tsv` covers a unit's RTL, `syn/config.mk`, the SDC, the Tcl helpers, the sign-off script and the unit's own files in `syn/units`, but not the flow scripts, the tools or the PDK, so a row stays current across a tool update. A change to a shared file makes every row stale. The RTL files are found by the `cml_` names that each file uses, so a name in a string also counts, which can only make a row stale too early. The hold-buffer count that `syn/post_cts.tcl` and the sign-off print counts instances named `hold*` and comes out below the resizer's own count (245 against 2,808 in `cml_data` in an earlier run), so the resizer's log is the figure to read. The count is not corrected. |
| bounded front-end proof | The proof of `cml_req_in` (B order per ID, and the issue-stage and FIFO rules inside it) is bounded at 12 cycles after reset, because its k-induction did not finish in 300 s. The write data buffer is a black box in that proof, so W data is checked by simulation only. The other proofs are unbounded. |
| WBQ data in the proofs | The WBQ proof cuts out its beat banks and decoder, so the data sent on W and its error flags are checked by simulation only. |
| mutant M08 | Waived in the table. It changes the reset value of `search_r`, which is only read in lane cycles, and every lane cycle follows a load since reset. That assumption is now the assertion `a_search_loaded`, run in every simulation. eqy (sby strategy, depth 8) did not prove it: with `search_r` matched its partition is not equivalent, and with it unmatched the partition of `o_move` is not equivalent, because a partition sees the load input as free. M15, waived before, is now killed by the WBQ's invariant that a free entry holds no pin. On M15, eqy proved 525 of 768 partitions in 25 minutes without deciding the rest. |
| mutant M37 | Waived in the table, the second and last waiver the specification allows. It changes the result of `lowest_slot` in `cml_data_early` for an empty vector, which is used only when a commit finds no open place, and the assertion `a_commit_one_whole` (run in every simulation) shows that every commit finds exactly one. eqy (sat and sby, depth 5) proved 42 of its 71 partitions and not those fed by the slot choice, so the waiver rests on that argument and the assertion, not on a proof. |
| control share of the mutant rows | 17 of the 36 rows are in control logic, not half, because the two rows that left the table with their lines (M04 and M05, the old sweep counter) were both control rows. A later draw can add control rows. |
| tag uncorrectable error in a DIRTY way | The line's data is lost, because its address is unknown beyond its set, so it cannot be written back. The loss is reported only through the error log (`ERR_TAG_UE`) and the UE interrupt. A later read of the address returns older data with OKAY, as the interface specification states. |
| tracker age timeout | The timeout is a round-robin sweep that clears one bit every `INTERVAL` cycles through the clear decode of the bit's channel. In a cycle in which that channel's controller sends a clear, the sweep waits. A bit is cleared at the latest 256 x `INTERVAL` cycles after its last set plus one cycle per wait, which is at most 256 x (`INTERVAL` + 1) while no controller input is valid two cycles in a row, and it can be cleared as soon as the cycle after it. There is no age per bit. A controller input that is valid in every cycle stops the sweep in every channel (design review row DR25), and the project's controller does not rule this out. Each of its subchannels clears at most every second cycle, but the two are merged into one clear a cycle, so the output stays valid in every cycle for as long as both subchannels keep issuing, every second cycle, a write that is the last one pending to its bank. Each wait lasts until such a run ends, which with refresh enabled is at the latest at the next refresh of either subchannel, so the slice alone gives no bound in cycles. Only victim choice is at stake, never data or progress. |
| fill bandwidth with interleaved fill beats | The fill-bandwidth figure assumes that the two beats of each fill come back to back, as the slice's memory model returns them. The interface lets beats of fills with different IDs interleave, and the slice then keeps R busy in fewer cycles, because a burst served from its fill waits for its second beat. A copy of `miss_stream_bandwidth_ids` whose memory model alternated the beats of two fills with up to 12 cycles of jitter, run once outside `make test`, gave 63.8% R busy against the 90% of the target. No make target measures this case. |
| limit of random_id_miss_mix | The test fails at or below 0.23 reads a cycle, the design review's figure for the failing case. No figure is stated for the fixed design, so a smaller loss of throughput would pass. |
| recording point of a held write-back B | `random_errors` takes a maintenance step to record the write-backs still waiting for B at the step's W, with 8 cycles of margin. The interface specification says only that they are recorded when the step has completed. |
| bank gain and write time | The controller model picks the cheapest queued write. With 30 or more banks in a queue it always finds another bank group, so the mean write cost is 2.00 cycles with the search on and off, on both builds (`make test`, `make bank_full`). The wider bank spread therefore does not show up as write time in this model. |
| protocol models on a loaded machine | `make model` passed on the final models at a load average of 15 to 16: the message model with the early return in 3,997,551 states and 154 s, the pipeline model in 2,692,344 states and 91 s. Its five-minute limit leaves little margin on a loaded machine, and the earlier message model ran past it twice at a load average of about 20. |
| protocol models and the early return | The message model now has reads served from their fills, cut down to one early place (the slice has four), a one-burst R output and writes to one of its three lines only, so that it finishes within five minutes. The case of a beat that waits for a committed place while another place holds an uncommitted burst needs two places and is not checked, fill errors on the early path are not modelled, and the cycle model of the tag pipeline was left as it was (the protocol models document says why). Two probes on copies of the model, with a rule of the specification broken on purpose, found a deadlock and an order fault, and each became a top-level test (`fwd_refuse_interleaved`, `fwd_id_hold_until_commit`). |
| peer model of the bank figure | The rate rule of the target runs (624) was applied on the 256 KiB build and seed 1 only. One-off runs on seeds 2 to 4 had no full queue, but in `make bank_full` on the 2 MiB build a controller queue was full for 1 and 3 cycles on two channels in the half with the search off, so the rate is just above the rule there. Each peer draws its dirty candidates afresh for every write-back, with RRPVs drawn independently (one candidate at the top RRPV in about 48% of draws, against 39% in the slice), and keeps the same write rate with the search on and off while the slice writes back 18% more with it on. The mix constants were measured on the 256 KiB build before the early return (mean 3.85 candidates, 3.84 after it) and are used on both builds. The specification does not say how a slice treats more than two peer hints in a cycle, and the testbench queues them. |
| fill beats share one input buffer | A fill beat that waits for its victim op, or for a place for an early burst while a committed burst still holds one, holds RREADY low for every ID. Both waits are bounded, because victim ops never wait for fills and a committed burst waits only for the slave's RREADY. |
| error counts with more than four reads outstanding | A read that allocates a tracker is replayed from the array when all four places for early bursts hold uncommitted bursts, and its poisoned or uncorrectable beats then add one `ERR_DATA_UE` each that a read served from its fill does not log. Counts of one injected error are exact only with at most four reads outstanding, as the interface specification states. `fwd_errors_deep` checks the range. |
| read-modify-write | A partial write hit holds later ops of its set and way until its write is done, so a stream of partial-write hits runs below the pass rate, at no less than two thirds of it (2.52 cycles a write in `write_hit_stream_rate`). |
| tag error reporting | One tag error event is logged per pass, so a row with two bad entries is under-counted. |
| poisoned word with a further bit error | Decodes as correctable and is miscorrected, the usual limit of SECDED. |
| line coverage | Verilator counts statement blocks, so continuous assignments are not measured by `make coverage`. |
| write data buffer in the proofs | The assertions of `cml_req_wdb` are written with `\|->` and `\|=>`, which the formal front end (`read_slang`) does not read. `make formal` therefore black-boxes the buffer in the front end's proof and constrains its outputs by assumptions on the oldest burst and the one behind it, so the buffer's own assertions, those of its burst-order head register among them, are checked in simulation only. A rewrite of them in the form the other units use was tried on a copy and proved with the real buffer in the harness; it is not applied, because it changes a file of the `cml_req_in` layout. |
| search gain with the top-level hint generators | `search_bank_spread` meets its 20% by a thin margin: +22.0% on seed 1 and +21.1% to +21.6% on seeds 2 to 4 of the present RTL, +20.7% to +22.3% on seeds 1 to 4 of the RTL before the issue stage's next-entry picks. The figure of record, `bank_spread` with the die-model peers, has about ten points of margin. |
| netlist test payloads | `make netlist` checks response and address fields (`o_s_bresp`, `o_s_rresp`, `o_s_rlast`, the IDs, `o_hint_bank`, the master address and data) only while their valid is high. They are unknown until first use after reset, which AXI allows. |
| memory controller: layout | `make pnr` lays out the controller unit by unit (the layout section) and does not pass. Only `cml_mc_clear_merge` has a passing row. The port budgets do not fit the period on the RTL they were generated from (every unit's delay would have to shrink to 0.69 of its synthesized value on the path through the write queue's pick and the scheduler), and they have not been generated again since the write queue was retimed. The write queue (135,883 cells) is far past the 40,000 cells at which the specification allows a reduced size, and the RTL has no reduced-size define. The scheduler, the DFI unit and the read queue are just past the limit and would be laid out whole. `cml_mc_scrub`, `cml_mc_csr` and `cml_mc_host` were taken through placement only (+429.5, +142.9 and -31.9 ps after placement), and the write queue, the read queue, the scheduler and the DFI unit were not started. No assembly is built for the controller, so the paths between its units are checked by the budgets only. |
| memory controller: X in an RTL-level netlist | While the controller's gate-level test was written, it ran on a netlist that Yosys wrote from the RTL without synthesis (read_slang, proc, flatten) in Icarus. There, the read queue's push-hit flags went unknown at the edge that took the first read, and then its pick and the scheduler's command, and the test stopped at its watchdog. The synthesized netlist of `make mc_synth` runs the same test with every control output known. The cause was not traced. |
| memory controller: mutants | The controller's 30 rows (M40 to M69, draw 5, 15 in control logic) run in `make mutants`: 28 killed and 2 waived (M40, M59), each a reset value that no reachable state reads. Two of the killed rows (M47, M48) survived the first run and are now killed by assertions added for them in the write queue (the data RAM is enabled only for an access, a free entry waits for no merge read). The limit of two waivers is counted per block, so the slice and the controller have two each. Neither waiver was tried with eqy. |
| memory controller: coverage and proofs | `make coverage` and `make formal` cover only the slice. No line, branch or cover-point figure and no proof exists for the controller. |
| memory controller: writes below the drain mark | Once a drain has ended at the low watermark, the writes left in the queue issue only when no host read waits, so under a steady read stream they can stay queued without bound. The data is still correct, because reads are served from the queue, but its bank clear waits as long. |
| memory controller: software command wait | While reads keep reaching their age limit, a waiting software command is held, with no stated bound. The bound on a read's wait assumes that software issues no command. |
| memory controller: PHY latency ranges | `t_phy_wrlat` must be 16 to 36 and `t_rddata_en` 4 to 48. Outside these ranges the DFI unit places data wrongly and only a simulation assertion reports it. The return buffer of sixteen lines is exactly enough at the largest PHY read latency of 64 nCK, with no margin (`mc5_stream_max_phy_latency` measures 85.5% against 85%). |
| memory controller: software rules not guarded | The controller does not guard against software clearing `dfi_reset_n` or `init_start` in normal mode, writing a map mask while a request is outstanding, setting `DRAIN.high` above 48 or below `DRAIN.low`, issuing a REFab while four refreshes are already pulled in, or setting `t_ras` no larger than `t_rcd`. The specification forbids each. |
| memory controller: command encoding and timing sources | The command encoding table and the DDR5-3200 figures of the timing table were written from a reading of the DDR5 standard (JESD79-5) that the search tools here could not confirm against the standard's own tables. tCCD_L_WR is the cautious 32 nCK, and tRTW is derived. |
| memory controller: subchannel model | RD and WR carry no row, so an access to a wrong row shows up only as wrong data in the reference model. Stored data survives a controller reset in the model. A fault takes effect at the RD command, so a fault injected between a RD and its data is not seen. The PRAC alert is simplified: it goes low the cycle after the ACT that reaches the row threshold, the back-off's RFMs reset every row at or above it, and the alert's minimum pulse width and alert-to-alert delay are not modelled. The model fails a back-off whose last RFMab comes after the alert's cycle plus `abo_window`, while the specification allows that deadline to move by a running all-bank hold and by update-window cycles; no test has met that case. The model file is one module of about 1,400 lines, past the 600-line guide. |
| memory controller: top-level testbench | The bank clear check allows a window of 16 cycles around each WR, and the drain test allows 38 to 44 entries at a drain's start and 5 to 10 at its end. The data of poisoned words is not compared. The PHY model never spreads a burst's read phases in the top-level tests. No top-level test writes `MAP_MASK` or checks `MAP_STATUS.bad` (the registers' unit testbench does). `same_id_line_reorder` never reached the inverted order in its eight rounds, because a write to a line is held while a forwarded read of it waits, and it accepts either order. In `rfm_hammer` every RFM was forced, so the RFM issued at RAAIMT in a free slot is shown only by the scheduler's unit test. The 32-bit counts are not driven to saturation anywhere, and `DEVICE_CE_COUNT` saturation only in the registers' unit test. The rate tests pass within four standard deviations of the specification's rate. The bound on a read's wait is checked from the AR handshake, so a read that is never accepted is caught only by the 20,000-cycle watchdog. The watchdog checks each read against the bound only until its first R beat, and the wait to the last beat is checked by the test's figure when the test ends. Tests with the bound on send no error bursts, because its E term is not modelled. The subchannel model takes an update window's rule strictly: every bank must be closed by the first DRAM clock of the cycle in which the window rises. `refresh_after_rda` reaches a refresh PREab inside an RDA's row cycle under random traffic (23 to 27 times per subchannel), not by a single timed read. |
| memory controller: two reads of one line | Two reads of one line that are outstanding together may see concurrent writes in different orders, even with the same ID. The protocol model found this and the specification now states it. The slice never has two reads of one line outstanding. |
| memory controller: repeated testbench code | The controller's AXI and APB masters and parts of its reference model repeat the slice's bus-functional models with other widths (about 20 runs of six or more lines in the AXI master alone), and the DFI and ECC unit testbenches share their set-up. One parameterized model per bus would serve both blocks. |
| memory controller: scrub under write-only traffic | The scheduler stays in write mode while no host read waits and the write queue is not empty, so a steady stream of writes alone holds the scrub read, and the patrol, back without bound. The scrub read has no age limit, so the specification gives no bound in cycles on a line's visit gap, only the pass period plus the read's own delay. |
| memory controller: demand write-back | With a failed device that is not yet marked, nearly every host read asks for a demand write-back, and most requests are dropped (and counted) while the four-entry queue of each subchannel is full. A write-back is cancelled by a write queue entry of its line up to the entry's release, even when that entry has issued, which can drop a safe write-back. |
| memory controller: merge reads in flight | At most three read-modify-write reads are in flight per subchannel since the op-queue fix (design review MC27), which caps the rate of partial writes. That cap was not measured. The unit case `check_rmw_landing_burst` does not fail on the old RTL, so the fix is shown only by `mc1_scrub_write_race`. |
| memory controller: copy held by writes to its line | A forwarded read's copy asks for the write data port one cycle after the read issues. A host write to the line is taken in the first cycle in which the entry's data is ready and merges, so the data is not ready again until its line write is done, and a write data read for a WR in every ready cycle keeps the copy off the port (design review MC42). A probe on a copy of the write queue, with a stand-in scheduler that issued one new entry as a WR every four cycles, held a copy for 20,000 cycles; in the whole controller a probe held one for 38 cycles, until the WRs ran out. Under such traffic a read's wait can pass the specification's bound. No test in the list shows it, and it is not fixed in this release. |
| memory controller: bound on a read's wait | The specification's bound was derived by reading the RTL, with no proof. The parts of its last term (the line writes ahead of a merge read, five cycles a copy, the count of return-buffer half conflicts), the hold-backs of an older read's ACT and RD by other banks' commands and the start of service were worked out by reading only, and no test aims at them. The bound is loose: 2,200 cycles at the reset values against a longest measured wait of 655 (`drain_read_wait`), and the last term is 226 cycles against 65 to 68 measured from a merge RD (`merge_gap_tail`) and 83 to 84 in a probe at the largest PHY latencies. |
| memory controller: read-hold test at AGE_LIMIT 1,024 | At AGE_LIMIT 1,024 (seed 2) `age_ar_hold` no longer catches a host that takes a read on AR without a free read queue entry, because such a host's wait (2,052 cycles on the RTL before the host fix) is within the bound of 2,712. Seed 1 (AGE_LIMIT 2,048) does catch it: such a host passes the bound of 3,884, and the present host's read waits 2,073 cycles. |
| memory controller: merge-read bank hold | Only the bank of the next merge read is held from younger reads, so the bank of the one after it can still be opened to another row while the next one is served. Probes outside the test list that aimed younger reads at that bank stayed within 1,326 cycles, against a bound of 3,529 at those settings, and no test has shown a miss. The bank of the write queue's pick reaches the read queue one cycle late, which matters only while no merge read is requested, for example at AGE_LIMIT 0. Younger reads past their own age limit now wait while the hold lasts. That every held read is released within its own bound was worked out by reading only. |
| memory controller: forced RFM count | No signal tells the scheduler that an ACT waits for a bank, so every RFM issued because a bank reached RAAMMT counts as forced. |
| memory controller: back-off limits | Two or four RFMab per back-off at the reset `t_rfmab` (118 cycles apart) do not fit the 8-bit `abo_window`, so such settings need a shorter `t_rfmab`. Back-off RFMs go ahead of a refresh at its limit, so the refresh rule holds only while alerts come at least ceil(`t_rfmab`/4) + 8 cycles apart, as the specification states. |
| memory controller: marked decoding | With a device marked, a single-symbol error on any other device is detected, not corrected (one erasure leaves one check symbol). An error on the marked device together with an error on one other device is reported as poison instead of detected for 1 in 255 error values, with RUSER set either way, so the logs count those words as poison. A poisoned word with an error on an unmarked device other than the marked one decodes as a correction for 90 of 22,950 patterns (0.39%), as the specification states. |
| memory controller: update response register | The register records the PHY's response time and is not read by the controller. Software must check that the PHY's figure covers the specification's acknowledge bound (261 cycles at reset timing, 380 with PRAC). |
| memory controller: mixed-traffic bus figure | The registered write pick, added for timing, lowered the data bus figure under the 2:1 mix from 87.6% to 78.5%, and taking a read on AR only when a read queue entry is free for it lowered it to 77.9% and 77.5% (target 60%). `random_read_busy` went from 91.59% to 90.34% with the same change (target 70%). |
| memory controller: second half not reviewed | The plan of the second half (marking, scrub, refresh management, back-off, updates) had no review by someone outside it, and no Murphi model covers scrub and its cancel rule. The faults found while it was built are design review rows MC25 to MC30. The fixes of design review rows MC34 to MC36 had no review by someone outside them. |
| memory controller: testbench build times | `cml_mc_ddr5_model_tb` and `cml_mc_csr_tb` take about 4 and 3 minutes to build with Verilator, because their tasks are called from many places and Verilator copies a task's body into each. The host testbench had the same cause and now builds in under a minute. |
| mutant table line numbers | 33 rows of the mutant table (slice and controller) give line numbers that later changes moved. `make mutants` finds each row's line by its text and prints the move, and it found every row's line in the CI run. |
| system test | `sys` runs no reset in traffic and no DRAM fault injection, and no fault was planted to show that its split or clear checks catch a broken path. It seeds and reads DRAM through the subchannel model's back door, and checks the clears from start to end, not each one's timing against its WR. |
| CI length | The last CI run took 34 min 2 s on 8 cores shared with a layout in detailed route and a controller synthesis, and the one before it 44 min 40 s with three layouts beside it, against 15 min 56 s in an earlier run with one synthesis beside it. It has not been measured on a machine of its own since, nor on 2 cores. The controller's subchannel-model and register unit testbenches are among the longest builds (see their row). |

# Canmore-LLC

Canmore-LLC is a memory-side last-level cache slice in SystemVerilog. One slice holds 2 MiB in
16 ways with 64-byte lines. It sits between one AXI4 slave port from the coherence home nodes and
one AXI4 master port to the DDR5 memory controllers, and it is configured over APB. Replacement
is 2-bit SRRIP with a bank-aware victim search that steers write-backs towards DDR5 banks with no
pending write. The target is ASAP7 at 400 MHz.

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
| `rtl/` | RTL, one module per file, and the file lists `cml_llc.f` (2 MiB) and `cml_llc_layout.f` (256 KiB) |
| `dv/tb/` | top-level testbench, bus-functional models and reference model |
| `dv/unit/` | unit testbenches |
| `dv/bank/` | DDR5 controller model, peer hint generators and the bank-parallelism tests |
| `dv/model/` | Murphi protocol models |
| `dv/tests.list` | every test run by `make test` |
| `doc/` | specification and design notes (reStructuredText) |
| `syn/` | OpenROAD flow configuration and constraints |
| `scripts/` | test runner and report scripts |
| `sw/include/` | register header |

## Build and test

The tools are Verilator 5, slang, Yosys with the `read_slang` frontend and Python 3. Synthesis
also needs the OpenROAD flow scripts with the ASAP7 platform, found through `FLOW_HOME`, and the
protocol models need `rumur`. Every command runs from the repository root and writes only under
`build/`.

The test command is `make lint test elab`. CI runs it through `bash .ci/run`, and then runs
`make coverage mutants`.

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Werror` on both builds. Any warning fails. Waivers sit in `rtl/lint.vlt`, each with its reason. |
| `make test` | Builds every testbench in `dv/tests.list` once and runs its tests in parallel. |
| `make elab` | Yosys reads each build with the RAM tiles as black boxes and fails on an undriven net, a latch, a logic loop or a multiply driven net. |
| `make coverage` | Runs the tests with Verilator line and branch coverage and fails below 90% of the RTL's points (exclusions with reasons in `dv/coverage/exclusions.txt`) or on an unhit cover point of the test plan. |
| `make mutants` | Applies each row of `dv/mutants/table.tsv` (deliberate test bugs) to a copy of `rtl/` and runs the test named in its row. Fails on a survivor that has no written waiver. |
| `make bank_full` | The bank-parallelism test on the 2 MiB build (about two minutes). |
| `make synth` | OpenROAD flow synthesis of the 2 MiB build, slow-corner timing before placement, and the area share of the tracker, hash and search logic. |
| `make model` | The Murphi protocol models (not part of CI). |
| `make clean` | Removes `build/`. |

A test passes only when it exits with code 0 and its last line starts with `PASS `. A test
named in the known-issues table below still runs and has its result printed, but it is not
counted in the closing line `N passed, M failed`.

## Measured results

Figures from the 256 KiB build unless the row says otherwise. Synthesis figures are before
placement, at the slow corner, with no wire load.

| figure | target | measured | make target |
|---|---|---|---|
| first read-hit beat after the AR handshake, idle | at most 14 cycles | 11 cycles (both builds) | `make test` (`rd_hit_latency`) |
| R-channel busy, all-hit random reads, no backpressure | at least 90% | 99.6% | `make test` (`rd_hit_stream_busy`) |
| distinct banks holding writes when a controller queue starts a drain, search on against off, 16 requesters, write-heavy, footprint four times the slice | at least 20% more | 36.33 against 29.89, +21.5% | `make test` (`bank_spread`, 256 KiB build) |
| same, 2 MiB build | at least 20% more | 36.24 against 29.89, +21.2% | `make bank_full` |
| hit rate, search on against off (reads and partial writes) | within 1 point | 25.07% against 24.98% (256 KiB), 25.04% against 24.92% (2 MiB) | `make test`, `make bank_full` |
| tracker, hash and search logic, share of standard-cell area excluding macros, 2 MiB build | at most 4% | 4.17% (781.7 of 18,759.2 um2: cml_blp 315.3, cml_repl_search 245.2, four lane hashes 49.7 each, set hash 22.7) | `make synth` |
| worst setup slack at 400 MHz, 2 MiB build | at least 0 | +524 ps, no failing path | `make synth` |
| fill bandwidth, read misses with random IDs, memory latency 52 cycles | none stated | 23.3 bytes a cycle (9.3 GB/s) | `make test` (`miss_stream_bandwidth`) |
| write-back throughput, eviction-heavy traffic | none stated | 5.5 GB/s | `make test` (`eviction_heavy`) |

The bank figure depends on the write rate of the fifteen peer hint generators, which the
requirements do not give. We set 40 write-backs per peer every 10,000 cycles before the first
measurement. With no peers the gain was 30.5%, and with 100 and 200 write-backs it fell to 15.4%
and 10.8% (measured on the first version of the search, before the area changes).

## Known issues

Missed targets, open items and weaknesses found by tests, models, reviews of the code or
reasoning. None of them is a known data corruption or hang.

| test or item | reason |
|---|---|
| area share of the tracker, hash and search logic | Missed after two attempts. The best figure is 4.17% in `make synth` against the 4% target (breakdown in the results table). The first attempt gave 6.00%. The second removed the search's own copy of the tracker, narrowed the lane hashes to the tag bits and simplified the tracker look-up. The 256-bit tracker in `cml_blp` alone is 1.7%. |
| bank figure against the peer write rate | The +20% target is met at the peer write rate we chose, and missed at higher peer rates (see the results). |
| fill bandwidth below 12.8 GB/s | `miss_stream_bandwidth` reaches 9.3 GB/s with random IDs, where same-ID reads wait for each other as the ordering rules require. No target is stated for it. |
| layout not run | `make pnr` (256 KiB build) has not been run, so routing, DRC and post-layout timing at both corners are unknown. The timing figures come from synthesis before placement. The tag RAM enable is driven from the issue decision and the MSHR check, the worst path before placement, and may need a register stage once wires are known. |
| gate-level simulation not run | The synthesized netlist has not been simulated in Icarus from X. |
| formal proofs | No SymbiYosys proof has landed yet, so `make formal` does not exist and ordering, exclusive ownership and progress rest on simulation, the unit assertions and the Murphi models. |
| mutants M08 and M15 | Waived in the table. Both change the reset value of a register that is never read before it is written. M08 was shown equivalent by an SBY miter under a protocol assumption that no assertion states yet, and M15 by the Yosys `equiv_induct` flow. Neither was proved by eqy or mcy. |
| fill beats share one input buffer | A fill beat that waits for its victim op holds RREADY low for every ID. The wait is bounded because victim ops never wait for fills. |
| read-modify-write | A partial write hit holds later ops of its set and way until its write is done, so a stream of partial-write hits runs at two thirds of the pass rate. |
| tag error reporting | One tag error event is logged per pass, so a row with two bad entries is under-counted. |
| poisoned word with a further bit error | Decodes as correctable and is miscorrected, the usual limit of SECDED. |
| line coverage | Verilator counts statement blocks, so continuous assignments are not measured by `make coverage`. |
| victim prediction | The reference model predicts victims exactly only when requests to a set are issued one at a time. Concurrent traffic is checked for data, order and exactly-once write-back. Array errors are injected only while the set is idle. |

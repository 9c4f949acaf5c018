Canmore-LLC test plan
=====================

The slice is tested at the top level against one transaction-level reference model, and
the units with the hardest internal rules also get testbenches of their own. The model and
every top-level test are written from the slice interface specification, without reading the
RTL. Where a test and the RTL disagree, the specification decides which one is fixed.

This document is the plan. A test named here exists only once it is in the repository. Its
only results are the formal proof table, because the depth and time of a proof are part of
what it shows. Other results, missed targets and failing tests are recorded with the results.

Testbench
---------

The top-level testbench is module-based SystemVerilog with tasks and bus-functional models.
There is one Verilator binary per build. A test is chosen with ``+test=<name>`` and a seed
with ``+seed=<n>``. Most tests run on the layout build (256 sets), where initialization takes
256 cycles instead of 2048, and a subset runs on the full build.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Component
     - Job
   * - AXI4 master BFM
     - Drives the slave port: every burst shape, supported and unsupported, random IDs,
       W before or after AW, random valid gaps, random RREADY and BREADY backpressure.
   * - Memory model
     - AXI4 slave on the master port with a DDR5 controller model: one 48-entry write queue
       per channel that drains from 40 entries down to 8, charging 2 cycles for a write to a
       different bank group, 8 for the same bank group and a different bank, and 32 for a
       same-bank row conflict. Programmable read latency (0 upward), R interleaving across
       IDs (random, or alternating between fills whenever two are ready), a fill's second beat
       held on request, random AR, AW and W backpressure, error responses and RUSER poison on
       request. Fills are taken as INCR from beat 0 or WRAP from beat 1 and answered in burst
       order, and error responses and poison follow the line half, not the beat number.
       It drives the controller clear inputs when the last pending write to a bank issues.
   * - Peer hint generators
     - Fifteen generators announce random banks. Their announcements are merged onto the two
       peer inputs, and any excess in a cycle is dropped, which the specification allows.
   * - APB master
     - Register reads and writes, maintenance operations, interrupt handling.
   * - Reference model
     - Holds memory contents and its own copy of the tag, state, RRPV, MRU, reserved-way and
       tracker state. It predicts every response and the acceptable range of read data (the
       prefix rule of the specification). It learns pass order and MSHR completions from unit
       boundaries inside the slice (the pass entering the tag pipeline, the completion claim
       and ops of the MSHRs) and the tracker inputs from the ports. From these and the
       documented pipeline timing it predicts every victim way, write-back line and data, and
       hint bank with its cycle. A mismatch fails the test.
   * - Port checkers
     - AXI4 and APB protocol rules on every port, per-ID order, no R interleaving, the
       master-side rules of the specification (one AR per ARID, no two ARs for one line, no AR
       for a line with a write-back in flight, same-line write-backs in order, full strobes,
       ARLEN and AWLEN 1, ARBURST INCR from beat 0 or WRAP from beat 1).
   * - Watchdog
     - Enforces the completion bound of the specification with the test's *L* and *N*, and a
       per-test cycle limit. An expiry is a failure.
   * - Error injector
     - Flips stored bits in the behavioural RAM models (one bit for a correctable error, two
       bits in one word or entry for an uncorrectable one).

Every test runs with assertions on, from random initial state (``--x-initial unique
--x-assign unique`` and ``+verilator+rand+reset+2``), on fixed seeds. A test ends by reading
back every line it wrote. Most tests then flush by clean-all, after which the model compares
memory with its own copy. A test passes only when every check has run and none failed.

The bank testbench (``cml_bank_tb``) is a second top level for the bank-aware search. Sixteen
requesters drive the slave port. A DDR5 controller model on the master port keeps one write
queue per channel with the sizes and costs above and sends the controller clears, and fifteen
peer slices write into the same queues and announce their banks on the peer inputs. The
testbench measures the specification's bank figure. The reference model's victim checker
predicts every victim under the sixteen-requester traffic, and the testbench compares the
order and data of every write-back with it. Every test ends by reading back the lines it
wrote.

Peer slices
~~~~~~~~~~~

On the die of the specification the sixteen slices are copies of one build. With the search
enabled every peer steers its own victims too, and the same build with the search disabled is
sixteen slices without it. The die model of the bank testbench (``+peer_model=die``, the
default) follows that. A peer slice starts a write-back in a cycle with the probability of its
rate, with at most eight of its own in flight, and chooses its bank as follows:

- With ``SEARCH_DIS`` set in the slice (read from the register in every cycle), it takes a
  uniformly random bank, which is what the RRIP victim of a random line gives.
- Otherwise it draws the DIRTY candidates of the victim's set from the slice's own mix below,
  each in a uniformly random bank, and applies the search rule of the specification against
  its own view of the tracker. The RRIP victim stands if it is a candidate in an unmarked
  bank. Otherwise the peer takes the highest RRPV among candidates in unmarked banks, then a
  bank group other than that of its last write-back, then the first one drawn.
- With no candidate in an unmarked bank it writes back the RRIP victim if that is DIRTY.
  If it is CLEAN, the peer writes nothing in that cycle and draws again in the next one, as
  its next miss would.

A peer's view is kept like the slice's tracker. Its own selections set bits. The selections of
the other fourteen peers and the slice's outgoing hints reach it in order on two inputs per
cycle, and the rest wait. Every controller clear reaches every peer, and each peer sweeps its
view at the slice's ``SWEEP`` interval. A peer's hint reaches the slice on the two peer inputs,
which the fifteen peers share in round robin, and its write is offered to the controller 12
cycles after that.

In ``bank_spread`` at the target rate below, 9.8% of the peers' draws with the search on find
nothing to write back and draw again, and 0.05% take a marked bank. At most 11 hints wait for
one peer's inputs.

The random model (``+peer_model=random``) keeps every peer on uniformly random banks whatever
``SEARCH_DIS`` holds. It stands for one slice with the search among fifteen without it, and
only ``make bank_rates`` runs it.

The own mix was taken from ``bank_spread`` on the 256 KiB build at peer rate 0 with the search
on, over the measured requests of seed 1. Rate 0 keeps the mix independent of the peer model.
At every own write-back the testbench reads the reference model's copy of the set from before
the pass and counts the search's DIRTY candidates (unreserved, not the MRU way), marked or
not, with their RRPV after aging. Every ``bank_spread`` run prints these figures for both
halves, and ``cml_bank_pkg`` holds the ones below. They were taken before reads were served
from their fills. On the current RTL the same run gives 43,270 write-backs, 3.84 candidates on
average and 180 RRIP victims among them, so the figures were kept.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value at 43,159 own write-backs
   * - Write-backs with 1, 2, 3 ... 14 candidates
     - 2,752, 7,788, 10,279, 8,819, 6,124, 3,648, 2,013, 988, 416, 213, 68, 18, 22 and 11
       (mean 3.85, never 0, 15 or 16)
   * - Candidates at RRPV 0, 1, 2 and 3 after aging
     - 80,653, 11,647, 68,693 and 5,229 (48.5%, 7.0%, 41.3% and 3.1%)
   * - Write-backs whose RRIP victim is a candidate
     - 223 (0.52%)
   * - Candidates in a marked bank
     - 36.8%, with 96.4 of 256 tracker bits set on average (37.7%)
   * - Candidate banks
     - Channel, subchannel, bank group and bank fields at most 3.2%, 2.9%, 7.6% and 3.0% off
       uniform

The peers draw each candidate's RRPV independently of the others. A one-off calculation
outside the testbench gives one candidate at the highest RRPV in 48% of such draws, where the
slice had 39%, and two in 29% against 38%. The
candidates are drawn afresh for every write-back, so a peer's sets keep no memory of the banks
it skipped. In the slice, candidates sat in marked banks about as often as tracker bits were
set (36.8% against 37.7%), so skipped lines did not gather in marked banks noticeably.

Peer write rate
~~~~~~~~~~~~~~~

The specification gives no write rate for the peer slices. The target runs use 624 write-backs
per peer every 10,000 cycles, which is the highest rate at which no controller queue is ever
full with die-model peers, in the half with the search on and in the half with it off. The
fixed search of ``make bank_rates`` finds it on the 256 KiB build, seed 1, to within 10
write-backs. The rule looks only at the queues and never at the gain.

We did not take the rate that sixteen copies of the slice would give, for these reasons:

- Each copy would write back at the slice's own rate under the test's traffic, 1,768
  write-backs every 10,000 cycles with the search on at peer rate 0.
- Four channels that issue one write every 2 cycles (another bank group) drain at most 20,000
  writes every 10,000 cycles. With the slice at its own rate, that leaves 1,215 for each peer,
  at which the controllers would write in every cycle. The queues would stay full and every
  slice, the one under test among them, would wait on them, so a drain start would sample a
  queue that backpressure holds near 48 entries.
- The two peer inputs carry at most 1,333 hints per peer every 10,000 cycles.

At 624 the four channels spend about 56% of their time writing. Above it a queue fills now and
then (3 cycles at 629 and at 645 with the search off, 1 cycle at 666 with it on, none at 634 and
639), and at 999 for over 3,500 cycles. The rule was applied on seed 1 only. One-off runs of
``bank_spread`` at 624 on seeds 2, 3 and 4, outside any make target, had no full queue and gains
of +30.6%, +30.7% and +30.8%. Before reads were served from their fills, the same search gave
681, and at 681 those seeds had a queue full for 7, 9 and 10 cycles in the half with the search
off.

With the search off the peers keep the same rate, while the slice itself writes back 15% less
often than with the search on (1,498 against 1,768 at rate 0). ``make bank_rates`` measures the
figure of both peer models at other rates.

Top-level tests
---------------

The last column names the design-review rows that the test exercises.

Reset and initialization
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Checks
     - Rows
   * - ``reset_first_access``
     - Ready outputs stay low through initialization and rise by ``SETS`` + 8. Requests
       offered from cycle 1 are accepted no earlier. Every register reads its reset value. A
       read offered in the first cycle after initialization misses, sends one AR and returns
       memory data, and the first allocation of a set takes way 0.
     - DR8
   * - ``reset_during_init``
     - Reset asserted at several points of the initialization. The initialization restarts
       and the bound counts from the new release. First access as above.
     - DR8
   * - ``reset_mid_traffic``
     - Reset asserted with R, W and B outstanding on both ports and APB busy, with every BFM
       and the memory model reset alongside. Every output is low in reset, hint inputs are
       ignored in reset, no stale beat or response appears afterwards, and the first access
       after initialization sees an empty cache and an empty tracker.
     - DR8
   * - ``no_accept_in_reset_init``
     - A read, a write and an APB read of ``ID`` offered while reset is asserted: none is
       accepted in reset, and each is accepted within ``SETS`` + 8 cycles of the release.
     - DR8
   * - ``reset_apb_mid_access``
     - Reset in one of the three APB phases of a write, for nine registers in turn, with the
       registers away from their reset values and an error logged: every register reads its
       reset value afterwards, and the last round accesses in the first cycle after
       initialization.
     - DR8
   * - ``reset_hints_ignored``
     - Peer hints driven during reset leave every bank unmarked, and peer hints in the first
       cycles after reset are taken, seen through the victim of a probe set.
     - DR8

Requests and ordering
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Checks
     - Rows
   * - ``smoke``
     - A short sequence of hits, misses, full and partial writes over two sets, with the
       completion bound checked.
     -
   * - ``burst_shapes``
     - Every supported read and write shape (INCR with AxLEN 0 at either beat, INCR AxLEN 1,
       WRAP from either beat, unaligned INCR starts), beat order, RLAST, strobe merging,
       writes with no strobe set.
     -
   * - ``unsupported_requests``
     - Each unsupported kind (FIXED, reserved burst, every other size, AxLEN 2 to 255, WRAP
       with AxLEN 0 or unaligned, INCR leaving the line): ARLEN + 1 SLVERR beats with zero
       data, W taken to WLAST, one SLVERR B, its place in the ID order, and no state change
       (no master traffic, later hits unchanged, no error logged).
     -
   * - ``exclusive_and_attributes``
     - AxLOCK, AxCACHE and AxPROT in every combination: served as normal requests and
       answered OKAY.
     -
   * - ``per_id_order``
     - Random IDs over a hit and miss mix: R in AR order per ARID, B in AW order per AWID,
       no R interleaving.
     -
   * - ``unsupported_r_stall``
     - Sixty-four reads of three IDs, three in four unsupported with 3 to 16 SLVERR beats and
       the rest hits, issued while RREADY is held low, then released (in a second round after
       a short stall and with RREADY high 30% of the time): every burst in its ID's order
       with its beat count, and every read completes.
     -
   * - ``rd_wr_same_line``
     - Reads and writes of one line outstanding together, random IDs and timing: every read
       returns a prefix within the envelope of the specification, and both beats of a read
       come from the same prefix.
     -
   * - ``write_order_same_line``
     - Writes to one line with different IDs and overlapping strobes: the later AW leaves
       its data, in the cache and in memory after the flush.
     -
   * - ``wrap_incr_alternate``
     - Alternating WRAP-from-beat-1 and INCR reads of hit lines: beat order, data, and the
       bank-port assertion in ``cml_data``.
     - DR5

Performance
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Checks and measures
     - Rows
   * - ``rd_hit_latency``
     - Idle read hit, every burst shape: cycles from AR handshake to first R beat. Target:
       at most 14.
     -
   * - ``rd_hit_stream_busy``
     - All-hit random reads of whole lines (two-beat INCR or WRAP), random IDs, RREADY always
       high: fraction of R cycles busy over the measurement window. Target: at least 90%.
     -
   * - ``same_id_hit_stream``
     - All-hit reads with one ARID, otherwise as ``rd_hit_stream_busy``: R busy. Target: at
       least 90%, the R-channel target of the interface specification (section Performance
       targets), which applies to one ID as to many.
     - DR4
   * - ``write_hit_stream_rate``
     - 64 lines in distinct random sets are cached by one read at a time, with ``SWEEP`` 0.
       Then 400 whole-line writes (AWLEN 1, INCR, random AWID) go to random ones of those
       lines with AWVALID and WVALID high until the last AW and W beat are taken, BREADY high
       and no reads, first with every strobe set and then with random strobes and no beat all
       ones. The testbench checks that AWVALID and WVALID never drop, and that the master port
       carries no AR (a partial-write miss would send one) and no AW. A full-line write miss
       sends nothing on the master port, so for that stream a hit is not checked at the ports.
       Figures: cycles per write between AW handshakes 20 and 380 of each stream. Limits: 2.10
       for full lines, the pass rate of one request per two cycles (interface specification,
       section Performance targets) with 5% margin, and 3.00 for partial writes, two thirds of
       that rate, which is what the read-modify-write row of the README known issues allows.
       Data is checked by the model, and memory after a clean-all.
     -
   * - ``wait_buffer_read_rate``
     - The same 64 lines are cached, and memory read latency is 150 cycles. A whole-line read
       of an uncached line on ARID 5 is followed at once by 40 whole-line reads of distinct
       cached lines on ARID 5, RREADY high. Checks: one AR on the master port, the first hit
       starts after the miss has ended, and data by the model. Each R beat goes to the oldest
       open read of its ID and the lines are distinct, so a read out of order fails the data
       check. Figure: mean spacing of the first R beats of the 5th to the 37th hit. Limit:
       2.15 cycles, the pass rate of one request per two cycles (interface specification,
       section Performance targets) with 7.5% margin.
     -
   * - ``random_id_miss_mix``
     - Random 8-bit IDs, seven reads in ten missing on new lines, memory read latency 52
       cycles: read issue rate (AR handshakes per cycle), mean fills in flight, per-ID order by
       the port checker. Limit: above 0.23 reads per cycle, the rate that the design review
       gives for this mix with about 17 misses pending when a held read blocks the AR queue
       head (row DR10). Neither the design review nor the microarchitecture states a rate for
       the design with the ID wait buffer, so the limit only detects the failing case.
     - DR10
   * - ``miss_stream_bandwidth``
     - Read misses only, random IDs, memory read latency 52 cycles (130 ns): fill bandwidth.
       The figure is printed with no limit, because random IDs add same-ID waits that the
       target does not cover. ``miss_stream_bandwidth_ids`` holds the limit.
     - DR13
   * - ``miss_stream_bandwidth_ids``
     - 1,024 read misses to distinct lines, with an ARID reused only every 256 reads and
       checked to be free by then, memory read latency 52 cycles (130 ns). The steady window
       runs from the 128th to the last but 128th RLAST handshake. Figures: slave R busy over
       that window (R handshakes divided by window cycles), fill bandwidth over the fills
       between the first and last 128, tracker waits, and the latency of one idle miss from
       the AR handshake to the first R beat and to RLAST. Tracker waits are the cycles in which
       ``u_mshr.o_free_count`` is 0 while at least one read has had its AR handshake and not
       yet its RLAST handshake. That port is the only internal signal behind the figures.
       Target: slave R busy at least 90% of the window, that is 28.8 of the channel's 32 bytes a cycle
       (12.8 GB/s at 400 MHz), which the 32 trackers must carry over about 150 ns of miss
       latency. The microarchitecture (section Budgets, MSHR count) gives a memory latency of
       130 ns as that point.
     - DR13
   * - ``eviction_heavy``
     - Write-heavy traffic over four times the capacity. One request in ten is a read of a
       recent victim, taken where possible from the lines that the reference model holds in
       the WBQ. Checks: at least one line read while its write-back waits in the WBQ is
       served with no AR on the master port (a forward), WBQ port assertions, memory
       contents. Write-back throughput is printed with no limit, because no document states
       one. The microarchitecture's one DIRTY miss per four cycles is a ceiling, not a target.
     - DR12
   * - ``search_bank_spread``
     - Sixteen requesters, write-heavy mix, footprint four times the slice, run with
       ``SEARCH_DIS`` 0 and 1: mean distinct banks holding writes when the controller model
       starts a drain, and hit rate. Target: at least 20% more banks, hit rate within one
       percentage point. The bank testbench measures the same figure in ``bank_spread``.
     -

Misses, trackers and the write-back buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Checks
     - Rows
   * - ``mshr_merge``
     - Reads and writes to a line with an MSHR: served after the fill in arrival order,
       writes answered before the fill, one AR only, and the attached writes in memory after
       the flush.
     - DR18
   * - ``merge_full``
     - A sixth request to a line with five waiting: held, then served as a hit.
     -
   * - ``set_full``
     - Sixteen misses to one set with slow memory, then a seventeenth request to the set:
       held until a fill completes, then allocated.
     -
   * - ``mshr_full``
     - Thirty-two misses outstanding: later reads and partial writes wait, full-line writes go
       on, everything completes within the bound.
     -
   * - ``fill_interleave``
     - Fill beats of different ARIDs interleaved and reordered, zero-latency memory, RREADY
       drops: data and poison land in the right lines.
     -
   * - ``wbq_forward``
     - Miss to a line whose write-back is held by AWREADY low: no AR, data from the WBQ, then
       the write-back completes.
     -
   * - ``wbq_full_credit_hold``
     - A set full of DIRTY lines, then AWREADY held low and twenty full-line writes to other
       lines of the set, each evicting a DIRTY line: at most 16 of the writes complete while
       AW is stalled, because every request waits at issue once all WBQ entries are busy.
       After the release every write completes, and the read-back and the memory check
       after clean-all see the newest data.
     -
   * - ``wbq_pin_b_race``
     - A miss hits a WBQ entry whose B arrives in the cycle of the lookup, the cycle after and
       just before the forward read, with the entry then reused by another eviction: the fill
       gets its own line's data.
     - DR2, DR15
   * - ``evict_refill_reevict``
     - A line in the WBQ is refilled from it, written and evicted again with AWREADY low,
       released at each point, and read between the two evictions: two AWs in order, newest
       data in memory last, the read sees the newest data.
     - DR3
   * - ``victim_fence_r_stall``
     - RREADY held low with hits queued on a way, then a miss that takes that way with a fast
       fill. Repeated with a clean-and-invalidate victim read queued. Old reads return old
       data, and the write-back carries the old line.
     - DR1
   * - ``hit_on_victim``
     - A request for a line issued right behind the pass that chose that line as victim,
       for CLEAN and DIRTY victims: the request misses and is filled from the WBQ copy or
       from memory.
     -
   * - ``id_wait_buffer_full``
     - Many reads of a few IDs with misses, enough to fill the ID wait buffer, followed by
       hits of other IDs: per-ID order, no deadlock, reads of other IDs keep going until the
       buffer is full.
     - DR10
   * - ``srrip_victims``
     - Sets filled and refilled with one request at a time: every victim and every RRPV
       follows the SRRIP rule, seen through AW addresses and later misses.
     -
   * - ``search_victim_rule``
     - Victims under the search, including a set where every DIRTY way maps to a marked bank,
       MRU exclusion and the bank-group preference.
     -

Reads served from the fill
~~~~~~~~~~~~~~~~~~~~~~~~~~

A read that allocates its MSHR is checked at the ports as the interface specification
describes it: the AR is a WRAP from beat 1 exactly when the read starts at beat 1, the first
R beat comes after the last fill beat handshake, and the burst has no idle cycle between its
beats. The testbench counts the cycles with ``o_s_rvalid`` low inside every burst, and these
tests require zero for the reads that they know to be served from a fill. Where a test depends
on a read being served from its fill, it keeps at most four reads outstanding, except
``fwd_early_places`` and ``fwd_refuse_interleaved``, which are about a fifth read.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Checks
     - Rows
   * - ``fwd_wrap_beat1``
     - One read miss at a time in every read shape (WRAP and one-beat INCR from beat 1,
       WRAP, INCR and one-beat INCR from beat 0, unaligned starts), plain, with memory gaps
       and RREADY backpressure, and with the second fill beat held back by memory for 100
       cycles, during which no R beat may be sent. The read returns exactly the fill data,
       and a later hit returns the stored line.
     -
   * - ``fwd_secondaries``
     - A read miss with 200-cycle memory, then a read, a partial write, a full-line write
       and a read of the same line, each issued once the previous one has been taken. The
       primary read returns exactly the fill data, the others are checked by the model, one AR
       only, and a waiting read with the primary's ID starts after the primary's last beat.
       Half of the rounds have RREADY backpressure.
     -
   * - ``fwd_from_wbq``
     - Read misses on DIRTY lines whose write-back is held in the WBQ by AWREADY low, in
       three read shapes, alone or with a read and a partial write right behind, and with the
       write-back released a few cycles after the read so its B races the lookup. No AR while
       the entry is held, and the primary read alone returns exactly the entry's data.
     -
   * - ``fwd_fill_errors``
     - Response errors and RUSER poison on the first beat of a WRAP fill, on beat 0 of an INCR
       fill, on both beats, on the beat that a one-beat read does not return, and response
       error with RUSER on one beat, then an uncorrectable and a correctable word in a WBQ
       entry that a WRAP read is served from. Checks: RRESP per beat, ``ERR_INFO`` kind, line,
       way and overflow, exact ``ERR_COUNT`` (the read served from the fill logs no data
       event, a waiting read or a later hit on the poisoned beat logs one), ``IRQ_STATUS`` and
       ``o_irq`` with only the UE interrupt enabled.
     -
   * - ``fwd_r_backpressure``
     - Random read-mostly traffic with RREADY high 35% of the time. Then three rounds of the
       deadlock case: a WRAP read miss whose second fill beat memory holds back, RREADY held
       low (or high 10% of the time), and twenty more misses on other trackers with same-ID
       chains, hits behind them, and a read and a partial write waiting on two of the misses,
       while memory alternates the beats of the fills. The held beat and RREADY are released
       in either order. Every request must complete within the watchdog.
     -
   * - ``fwd_fill_interleave``
     - Pairs of read misses whose second fill beats memory holds until both first beats have
       been taken (WRAP from either beat against INCR and one-beat reads): each read returns
       exactly its own fill. Then random read-mostly traffic, in which memory alternates the
       beats of different fills whenever two are ready, with poison and response errors on
       some lines.
     -

   * - ``fwd_id_order``
     - Order within one ID across the array and the fill, with memory latency 0 and RREADY
       low while the reads queue: Z (ID 7) and A (ID 5) hit, B (ID 5) misses into an empty
       set right after A's AR handshake, and C (ID 5) hits once B's fill is in (or after 100
       cycles). A's burst must end before B's starts and B's before C's. Repeated with A an
       unsupported read and with B filled from a WBQ entry. Then random reads of two IDs,
       hits and misses, with RREADY high 40% of the time, where the model checks every burst
       against the oldest open read of its ID.
     -
   * - ``fwd_early_places``
     - Four read misses take their first fill beats while memory holds their second beats,
       and every line has one poisoned word, so the UE count shows which reads were served
       from the array. A fifth miss then gets its fill while all four places hold bursts not
       yet committed to R: it must complete from the array before the held beats are
       released (UE count 6, five fill events and its data event). In a second round the
       fourth fill completes under a stalled R channel, so one place holds a committed burst.
       The fifth read is then served either from its fill, starting after the committed
       burst has left (UE count 5), or from the array (UE count 6), and a sixth fill offered
       after the fifth must not be taken before the committed burst starts to leave, because
       the fill buffer holds two beats. A third round queues a WRAP fill on the master R
       channel behind the fill of a way whose old line still has reads queued behind a
       stalled R channel. Every request must complete within the watchdog.
     -
   * - ``fwd_errors_deep``
     - Read-only random traffic with up to 24 reads open and poison or response errors on up
       to 80 lines. A read served from its fill logs no data event and one served from the array
       logs one per SLVERR beat, so ``ERR_COUNT`` must show no CE and a UE count from the
       number of fill beats with an error up to that plus every SLVERR beat. The test fails
       if it never had more than four reads open.
     -
   * - ``fwd_refuse_interleaved``
     - From the protocol model's deadlock probe. Three reads hold early places with their
       second fill beats withheld, A (ID 1) takes the fourth place and a write attaches to its
       tracker, and memory returns A beat 0, B beat 0 (ID 0), A beat 1 and B beat 1, offering
       A's second beat only once B's first has been taken. A and B must finish while the three
       places still wait, A returns exactly its fill and a later read sees the write. The
       first round has B in A's set and no error (``ERR_COUNT`` stays zero). The second has B
       in another set with one poisoned word, so the UE count of 2 shows that B was served
       from the array.
     -
   * - ``fwd_id_hold_until_commit``
     - From the protocol model's order probe. A (ID 1) misses and completes, B (ID 0) misses,
       and once B's first fill beat has been taken at the master R channel a one-beat hit on A
       with ID 0 is issued while memory holds B's second beat for 150 cycles. The testbench
       watches the slave R channel itself: no ID 0 burst during the hold, then B's two beats
       with its fill data before the hit's beat. Repeated with RREADY low from before the
       release to 30 cycles after the last fill beat, for 20 cycles from that beat, for 20
       cycles from three cycles after it, and with RREADY high 30% of the time.
     -

Bank hints
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Checks
     - Rows
   * - ``hint_sideband``
     - One ``o_hint_valid`` pulse per DIRTY selection, eviction or maintenance, with the hash
       of the line, for the reset masks and random masks. The hint sequence matches the AW
       order. Peer sets and controller clears on one bank in one cycle, and random hint
       storms, never change data.
     -

Maintenance and registers
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Checks
     - Rows
   * - ``apb_basic``
     - Reset values, unmapped offsets with PSLVERR and a first access with no wait state after
       initialization.
     -
   * - ``apb_registers``
     - Reset value, access type and width of every field, unmapped offsets with PSLVERR,
       writes to read-only registers, PREADY low during initialization, ``INTERVAL`` 0 and
       nonzero accepted.
     - DR9
   * - ``irq_status_enable``
     - Every ``IRQ_STATUS`` bit set by its event with the interrupt disabled, each enable bit
       gating its own status bit, write-1-clear bit by bit, ``o_irq`` following enabled status
       only, the error log holding the first event, counter saturation and clearing.
     -
   * - ``sweep_register``
     - ``SWEEP`` 0 keeps a marked bank marked, a nonzero interval clears it once the sweep
       pointer reaches it, and small intervals clear it within 256 x ``SWEEP`` cycles plus
       the cycles in which a due sweep waited for a controller clear in its channel. The
       testbench follows the pointer and the waits from the rule of the specification.
     - DR9
   * - ``setway_ops``
     - Clean and clean-and-invalidate on INVALID, CLEAN, DIRTY and reserved ways, GO while
       busy ignored, ``SETWAY_DONE`` interrupt.
     -
   * - ``setway_busy_until_b``
     - Set/way clean of a DIRTY line with B delayed and other entries occupied: ``BUSY`` stays
       high until every entry occupied at the end of the step has its B, and memory holds the
       line when ``BUSY`` reads 0.
     - DR16
   * - ``setway_clean_reserved``
     - Set/way clean and clean-and-invalidate of a way reserved by a partial-write miss and by a
       read miss: ``BUSY`` holds until the fill, memory holds the merged line at the end, and
       a freshly filled CLEAN line is not written back.
     -
   * - ``clean_all_basic``
     - Clean-all over a cache with DIRTY lines and no traffic: memory matches the model at
       ``DONE``, ``CLEANALL_DONE`` interrupt, duration within the bound.
     -
   * - ``clean_all_aw_stall``
     - Line D is DIRTY at GO in the last set, which the walk reaches last. The walk's own
       write-backs (four lines of set 3) are answered first. A read miss then evicts D with
       AWREADY held low, and no other line is DIRTY, so no write-back queues behind the AW of
       D. Checks: all ``SETS`` x 16 steps of the walk finish within the clean-all bound
       (interface specification, section Completion bound) with D still held, and ``BUSY``
       stays 1 and ``DONE`` 0. After AWREADY is released, ``DONE`` comes only after the B of
       D, and memory then holds every write answered before GO.
     - DR6
   * - ``clean_all_misses_in_flight``
     - Clean-all while misses are outstanding, including write misses: reserved ways are
       waited for and cleaned, memory holds every write whose B preceded GO.
     -
   * - ``wb_bresp_error``
     - SLVERR and DECERR on write-backs from eviction, set/way and clean-all: ``ERR_WB_RESP``
       with the line address, ``UE`` interrupt, ``FAIL`` in the operation's status.
     - DR17

Errors
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Checks
     - Rows
   * - ``ecc_tag_errors``
     - Single-bit tag errors in tag, check and state bits are corrected, written back and
       logged once. Double-bit tag errors make the way INVALID, drop a DIRTY line without
       write-back and are logged. One event per pass, log fields, counters, overflow, the same
       under set/way steps, and the hint bank of a DIRTY victim with a corrected tag error.
     - DR20
   * - ``ecc_data_errors``
     - Data CE corrected on R and under a read-modify-write, and logged. Data UE gives SLVERR
       on that beat only. Partial write over a UE word stores it poisoned, a full-word write
       clears it.
     -
   * - ``poison_roundtrip``
     - UE word in a DIRTY line, evicted with its WUSER bit, read again: SLVERR. Fills with
       RUSER poison and with error responses: the right words poisoned.
     - DR7
   * - ``wb_single_bit_error``
     - Single-bit and double-bit errors in victim data, in the data array and in a held WBQ
       entry: corrected on W and on a forward, or sent with WUSER and read back as SLVERR, with
       ``ERR_WB_CE`` or ``ERR_WB_UE`` logged.
     - DR7
   * - ``fill_errors``
     - Fill response errors and RUSER poison with reads and partial and full-word writes
       waiting: SLVERR on the affected beats only, ``ERR_FILL_RESP`` or ``ERR_FILL_POISON``
       logged, UE counts and status. A beat with both gives one event. The read that
       allocated the MSHR is served from its fill and adds no data event of its own.
     - DR7
   * - ``victim_ce_mid_traffic``
     - Single-bit error in a DIRTY line while two misses to its set wait for slow fills, the
       line then evicted by a third miss. Variants have reads of the line queued ahead with
       RREADY low, the write-back held in the WBQ and read back from it, and fills returning
       around the eviction. The write-back carries corrected data, the CE is counted and
       logged, and a later read returns the newest data.
     - DR7
   * - ``victim_ue_mid_traffic``
     - As ``victim_ce_mid_traffic`` with a double-bit error. The write-back carries WUSER on
       that word only, the UE is counted and logged, a later read gets SLVERR on that beat and
       correct data on the other, and memory holds the other words.
     - DR7
   * - ``tag_error_mid_traffic``
     - Tag errors with a fill outstanding in the set. A CE in the state bits of a DIRTY way is
       corrected by a hit and the line is still written back later. A CE in the reserved way
       is found by a request waiting on its MSHR. A UE in a DIRTY way is taken as INVALID by
       the next miss with no write-back, and a UE in a CLEAN way is found by a hit. Flips
       swept over the cycles of one pass each give exactly one event, except a flip that lands
       between the row read and the row write of a pass that writes the row, which gives none.
       The pass state at the flip comes from the victim checker, as in ``random_errors``. The
       last eight flips follow write hits at 0 to 7 cycles after the handshake, so they cross
       both ends of that window.
     - DR20

Random
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Checks
     - Rows
   * - ``random_mix``
     - Random reads and writes of every shape, random IDs, a footprint from a few sets to
       several times the capacity, full model checking.
     -
   * - ``random_backpressure``
     - As ``random_mix`` with random backpressure on every ready input and memory latency
       from zero upward.
     - DR1
   * - ``random_errors``
     - As ``random_mix``, with RUSER poison and fill response errors on some lines, and
       array errors injected one at a time at random points. Single-bit and double-bit flips
       go into tag entries, into data words of cached lines and into beat 1 of a write-back
       held in the WBQ. Tag CEs are injected under traffic, with only their set kept free of
       new requests, and some land between a pass's row read and its row write. The other
       kinds run on a briefly drained slice so that every count is exact. Each injection is
       checked against ``ERR_COUNT`` and the log. A flip in a pass that writes the row counts
       zero and a flip in a pass that keeps it counts exactly one, by the row-write rule of
       the specification. Data and WBQ CEs give corrected data and one CE per beat read, forward or W send.
       Double flips give SLVERR, WUSER poison and their UE counts. A tag UE is logged at its
       way, and its line is dropped without write-back and read back with memory's older
       data. The memory model also answers a random share of write-backs under this traffic
       with SLVERR or DECERR, and stops doing so while an episode drains.
       A second phase follows a clean-all, so no DIRTY line is left, and runs traffic over
       fresh lines with no poison in windows that start and end on a drained slice. In each
       window the UE count equals the number of B errors, the log holds ``ERR_WB_RESP`` with
       the line of the first one and way 0, and the UE status bit and ``o_irq`` follow the
       enable. Some windows run a set/way operation or a clean-all on a fenced set while the
       other write-backs answer OKAY. ``FAIL`` is then expected exactly when the operation's
       own write-back gets an error, or when a traffic write-back whose B is held until the
       step has passed W gets one.
     - DR17
   * - ``random_maintenance``
     - As ``random_mix`` with set/way operations and clean-alls at random times.
     - DR6

Each random test and ``reset_mid_traffic`` runs on seeds 1 to 8. Each prints the number of
victims and hint banks it checked, and a random test that checks none fails.

Bank testbench tests
--------------------

.. list-table::
   :header-rows: 1
   :widths: 26 54 20

   * - Test
     - Checks and measures
     - Rows
   * - ``bank_spread``
     - Sixteen requesters, write-heavy mix, footprint four times the slice, die-model peers at
       the derived peer rate, one run with the search on and one with it off: mean distinct
       banks holding writes at a drain start and hit rate, with the targets of
       ``search_bank_spread``. It also prints the own victim mix of both halves. The 2 MiB run
       is in ``make bank_full``.
     -
   * - ``hint_peer_clear_same_cycle``
     - A peer set and a controller clear of one bank one cycle apart and in the same cycle, on
       every channel and both peer inputs, and an own selection: the predicted victim in each
       case.
     -
   * - ``hint_all_ports_every_cycle``
     - Every peer and controller input active in nearly every cycle under traffic: data
       read back intact.
     -
   * - ``search_toggle_mid_traffic``
     - ``SEARCH_DIS`` written at random times under traffic: register value and data.
     -
   * - ``mask_change_mid_traffic``
     - Hash masks rewritten at random times under traffic: register values and data.
     -
   * - ``sweep_clears``
     - A marked bank swept at ``SWEEP`` 4, a bank set in every cycle staying marked against
       the sweep, and ``SWEEP`` 0 keeping a bank marked, each seen through the victim.
     - DR9
   * - ``dirty_ways_all_marked``
     - Every DIRTY way of a set in a marked bank with a DIRTY and with a CLEAN RRIP victim,
       and one unmarked DIRTY way left as the only candidate: the predicted victim, write-back
       and hint.
     -

Unit tests
----------

Unit testbenches sit in ``dv/unit`` as ``<unit>_tb``. Each one is self-checking, takes
``+seed=<n>``, ends with a cycle watchdog and prints ``PASS <name>`` or ``FAIL <name>:
<reason>`` as its last line.

.. list-table::
   :header-rows: 1
   :widths: 26 54 20

   * - Test
     - Checks
     - Rows
   * - ``cml_secded_tb``
     - Encode and decode for 64-bit words and both tag widths: every single-bit error
       corrected, every double-bit error flagged, ``POISON_FLIP`` decodes as uncorrectable.
     -
   * - ``cml_fifo_tb``
     - ``cml_fifo`` at depths 1, 3, 4 and 8 against a queue model under random push and pop.
     -
   * - ``cml_sram_tb``
     - ``cml_sram_1p`` with its macro tiling (behavioural macro models) against a reference
       memory: the array shapes of both builds at the latency they use, and the data bank
       shapes at read latencies 1, 2 and 3.
     -
   * - ``cml_blp_tb``
     - Bank tracker against a cycle model: own, peer and controller sources on one bank in
       one cycle and on different banks, sweep timing and order, a sweep waiting for a clear
       in its channel, an interval lowered during a sweep, and the outgoing hint.
     - DR9
   * - ``cml_req_in_tb``
     - Every hold and credit rule, ID wait buffer order and fullness, unsupported request
       classification, WDB merging with W before AW. Every accepted maintenance step leaves
       later as one pass, in accept order. With every even slot free and no hold, each source
       alone issues one pass per two cycles: writes with full and partial strobes, reads of one
       ID released from the ID wait buffer, mixed IDs in the buffer (the next pick lies below
       the issuing entry or above held ones), and maintenance steps offered back to back. For
       that last case the tag pipeline model treats a maintenance pass as short, so it closes
       no slot.
     - DR10
   * - ``cml_tag_pipe_tb``
     - Tag pipeline against a model of the set rows: hit and miss decision, SRRIP victims,
       injected tag errors, and the bank-aware search with each of its rules left out once
       in the model to show that it decided a pass.
     -
   * - ``cml_mshr_tb``
     - Interleaved fills, victim-op gating, WBQ forwards, completion streaming with busy
       passes and queue credits, fill errors.
     - DR1
   * - ``cml_data_tb``
     - Op sequences with fills against a line model with its own SECDED code: one access per
       bank per cycle, burst order, read-modify-write hold, victim beats and retire, poison
       rules, R backpressure.
     - DR5
   * - ``cml_wbq_tb``
     - Second allocation of a line: older entry stops forwarding, new AW waits for the older
       B, pin against B in one cycle, forward data, W correction and poison, B errors.
     - DR2, DR3, DR15
   * - ``cml_csr_tb``
     - Registers against a cycle model, with a model of the passes and the WBQ: maintenance
       steps, retries including every step answered with ``retry``, the end of an operation
       after its recorded B responses, ``FAIL`` per operation kind, error log, counters and
       interrupt.
     - DR19

Tests from the protocol models
------------------------------

The protocol models turned each removed rule into a stimulus (see the protocol models
document, section Results). The other stimuli are covered by tests above, and these five are
top-level tests of their own.

.. list-table::
   :header-rows: 1
   :widths: 26 54 20

   * - Test
     - Checks
     - Rows
   * - ``setway_clean_reevict_order``
     - Set/way clean of DIRTY A with AWREADY low, a write to A, A evicted again by a miss,
       and memory ready to return the second B first: the write-backs reach memory in
       eviction order.
     - DR3
   * - ``same_id_hit_behind_miss``
     - One ID reads A, which misses, and then B, which hits: R in order within the ID.
     -
   * - ``write_attach_then_evict``
     - A read miss on A, a full write to A before the fill, and A then evicted: the
       write-back carries the write.
     - DR18
   * - ``back_to_back_same_line_miss``
     - Two IDs read A in consecutive issue slots: one MSHR and one AR.
     -
   * - ``long_pass_slot``
     - A miss with a DIRTY victim, then a request to another set in the next issue slot:
       the second pass waits for the slot after, and no two passes reach W in one cycle.
     -

Cover points
------------

Cover points are counted from the coverage database. Each must be hit at least once over the
test suite.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Cover point
     - Event
   * - ``cp_wrap_beat1_after_incr``
     - WRAP read from beat 1 queued right behind a read ending in bank 1
   * - ``cp_same_id_hit_behind_hit``
     - Same-ID read issued in the even cycle after a hit's T1
   * - ``cp_long_pass``
     - Long pass followed by a closed issue slot
   * - ``cp_id_wait_full``
     - ID wait buffer full with the AR head ID-held
   * - ``cp_merge_full``
     - Merge-full hold
   * - ``cp_set_full``
     - Set-full hold
   * - ``cp_mshr_credit_hold``
     - Hold on MSHR credits
   * - ``cp_wbq_credit_hold``
     - Hold on WBQ credits
   * - ``cp_opq_credit_hold``
     - Hold on data-op queue credits
   * - ``cp_fill_held_by_victim_op``
     - Fill beat waiting for its victim op with RREADY low
   * - ``cp_fill_interleave``
     - Beats of two fills interleaved on R
   * - ``cp_forward_before_landed``
     - Forward requested before the entry's data landed
   * - ``cp_pin_b_same_cycle``
     - Pin and B of one entry in one cycle
   * - ``cp_second_eviction_same_line``
     - Second WBQ entry for a line with the first still waiting for B
   * - ``cp_rmw_hold``
     - Op held behind a read-modify-write of its line
   * - ``cp_tag_ce``, ``cp_tag_ue``
     - Tag errors
   * - ``cp_data_ce``, ``cp_data_ue``
     - Data errors on R
   * - ``cp_poison_partial_write``, ``cp_poison_full_clear``
     - Partial write over a UE word, full-word write over a poisoned word
   * - ``cp_fill_resp_error``, ``cp_fill_ruser``
     - Fill errors
   * - ``cp_wb_ce``, ``cp_wb_ue``, ``cp_wb_bresp_error``
     - Write-back errors
   * - ``cp_err_overflow``, ``cp_err_count_saturate``
     - Log overflow, counter saturation
   * - ``cp_maint_retry``
     - Maintenance step on a reserved way
   * - ``cp_cleanall_with_misses``
     - Clean-all walk while MSHRs are busy
   * - ``cp_peer_clear_same_bank``
     - Set and clear of one bank in one cycle
   * - ``cp_unsupported_each_kind``
     - Every unsupported request kind, read and write
   * - ``cp_exclusive``
     - Exclusive read and write
   * - ``cp_reset_mid_r``, ``cp_reset_mid_w``, ``cp_reset_in_init``
     - Reset with R or W in flight, reset during initialization

Flows
-----

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Target
     - Checks
   * - ``make lint``
     - Verilator ``-Wall`` and slang on each shipped build. Every waiver has a reason.
   * - ``make test``
     - Every line of the test list (unit, top and bank kinds) on its fixed seed, with
       assertions on. The bank figure of the 2 MiB build runs only in ``make bank_full``.
   * - ``make elab``
     - Yosys reads each build and finds no unintended latch, combinational loop, undriven or
       multiply driven net.
   * - ``make coverage``
     - ``scripts/coverage.py`` runs the test list with Verilator line and branch coverage.
       Lines and branches of the RTL must reach 90%. Exclusions are in
       ``dv/coverage/exclusions.txt``, each with its reason. The cover points of this plan
       are in ``dv/coverage/cml_cover_points.sv``, and each must be hit. The ``bank-full``
       line is left out, because the same test runs on the 256 KiB build, and each ``top
       full`` line runs on the 256 KiB build unless that build already runs it with the same
       seed.
   * - ``make mutants``
     - One-line RTL faults from the mutant table in ``dv/mutants/table.tsv``, each applied to
       a copy of the RTL and run against the test named in its row.
   * - ``make formal``
     - ``scripts/formal.sh`` runs every task of every ``dv/formal/*.sby`` in parallel (up to
       ``JOBS``), each with a 300 s wall-clock limit, and prints one line per task with its
       mode, depth or "unbounded", result and run time, then "N proved, M failed". A failed
       assertion, an unreached cover, an undecided or timed-out proof, a model without
       properties, a missing tool or solver and an unparsed status all fail the target.
   * - ``make bank_full``
     - ``bank_spread`` on the 2 MiB build (the ``bank-full`` line of the test list), outside
       CI, with a limit of 3,600 s per run. A missed target fails it, as in the 256 KiB run.
   * - ``make bank_rates``
     - One table per peer model (die, then random). Each gives the bank figure at peer rates
       0, 40, 100 and 200, at the highest rate at which no controller queue is ever full, and
       at the slice's own write-back rate with the search on if no queue fills there, each
       with the slice's own write-back rate, outside CI. The highest rate is found by a fixed
       search between 0 and 1,333 (two peer inputs shared by fifteen peers allow no more),
       kept to 10 write-backs.
   * - ``make netlist``
     - The 256 KiB build synthesized by the flow and run in Icarus from X with the ASAP7 cell
       models of the flow and the fakeram models in ``syn/``, outside CI. One directed test
       (``dv/netlist``) with its own AXI4 memory: register reads, full-line and partial
       writes, hits and misses, 18 lines to one set for dirty evictions, and a read-back of
       every line. Every valid and ready output, ``o_hint_valid``, ``o_irq`` and
       ``o_pready`` must be known from the first reset edge and low in reset, and payloads
       known while their valid is high.
   * - ``make model``
     - The two Murphi protocol models with Rumur, outside CI (see the protocol models
       document).
   * - ``make synth``
     - The 2 MiB build: area per hierarchy for the 4% target and worst setup slack at
       400 MHz, slow corner, before placement (DR11, DR14).
   * - ``make pnr_budgets``
     - Synthesizes each unit of the 256 KiB build with the flow, times each alone at the slow
       corner, and writes the maximum delay of every port between two units so that the
       driver's output delay and the receiver's input delay add up to the period plus the
       wire allowance. Fails when a path between units does not fit the period with every
       unit's synthesized delay plus 50 ps, or on an unparsed line of the timing.
   * - ``make pnr``
     - The 256 KiB build laid out unit by unit with the OpenROAD flow at the WC and BC
       corners, outside CI, then assembled from the units with the flow's hierarchical mode.
       ``scripts/pnr_report.py`` fails a unit on a missing or unparsed report line, a port
       delay without its reference pin, a router DRC violation, an unrouted net or a negative
       setup or hold slack at either corner. It records each unit in
       ``syn/pnr_results.tsv`` with a hash of the files its layout read, and a row whose hash
       no longer matches does not pass. A passing unit keeps its abstract and WC and BC
       timing models in ``syn/pnr_results``, each marked with the hash of its row. The
       assembly runs only when all seven rows pass, reads those kept files, and fails on the
       same criteria and on a kept file whose hash is not that of its row.


Formal proofs
-------------

Each unit with ordering or ownership rules is proved with SymbiYosys on a harness
(``dv/formal/<unit>_formal.sv``) around the real unit. The properties themselves are the
concurrent assertions at the end of each module. Each is one expression over the unit's signals
and helper registers of its assertion section, so the same assertion runs in every Verilator
test and in the proof. The harness holds only the environment, as assumptions, and the covers.

- The proofs read the RTL with ``read_slang --no-synthesis-define``. Without it Yosys defines
  ``SYNTHESIS`` and drops every assertion section without a message.
- Proofs run at the smallest sizes at which requests collide, through parameters of the same
  RTL: four IDs (``IDS`` of ``cml_req_in`` and ``cml_req_issue``), lines of two sets and four
  tags, 2-bit FIFO data, and FIFO depths 1, 3, 4 and 8.
- An order assertion follows one element from the moment it enters until it leaves and
  counts the elements of its ID ahead of it. A phase register, left out of reset, picks one
  element in every period, a power of two above the depth for ``cml_fifo`` and ``cml_skid``
  and 16 for the reads and writes of the front end. A proof covers every phase, and a
  simulation run follows a random one. The first element of the chosen phase is always followed, so a
  proof finds a fault that needs fewer arrivals than the period.
- Every ``.sby`` file has a cover task whose covers show that the cases the properties are
  about (full queues, reads that wait behind two of their ID, SLVERR among OKAY responses of
  one ID) are reached. An unreached cover fails the run.

The results and wall-clock seconds below are from one ``make formal`` with ``JOBS=8``, in
which all 20 tasks of the repository ran side by side on 8 cores. The cover tasks are not
listed. They all passed, in 1 to 61 s. The whole run took 125 s. The harnesses of
``cml_req_issue`` and ``cml_req_in`` were changed after that run for the next-entry picks of
the issue stage. The last ``make formal`` with ``JOBS=2`` gave the same results for every row,
in 97 s for the whole set, with 5 s for the issue stage's proof and 6 s for the front end's
bounded check.

.. list-table::
   :header-rows: 1
   :widths: 32 13 27 16 12

   * - Property
     - Unit
     - Assertions
     - Result
     - Time (s)
   * - No overflow or underflow, count in range
     - ``cml_fifo``
     - ``a_no_overflow``, ``a_no_underflow``, ``a_count_range``
     - Proved at depths 1, 3, 4 and 8
     - 1, 2, 3, 30
   * - Data leaves in order, nothing lost
     - ``cml_fifo``
     - ``a_data_order``, ``a_follow_kept``, ``a_follow_one``, ``a_pointers``
     - Proved at depths 1, 3, 4 and 8
     - same run
   * - No overflow or underflow, no bubble
     - ``cml_skid``
     - ``a_no_overflow``, ``a_no_underflow``, ``a_no_bubble``
     - Proved
     - 2
   * - Data leaves in order and holds while stalled
     - ``cml_skid``
     - ``a_data_order``, ``a_follow_kept``, ``a_hold_valid``, ``a_hold_data``
     - Proved
     - same run
   * - A read is not issued while an older read of its ID is before T1 or waits on a miss
     - ``cml_req_issue``
     - ``a_read_id_hold``, ``a_pending_reads``
     - Proved
     - 5
   * - Reads of one ID issue in AR order
     - ``cml_req_issue``
     - ``a_read_order_direct``, ``a_read_order_waited``, ``a_wait_id_order``
     - Proved
     - same run
   * - No pass issues to a set held by a pass in flight or an MSHR completion
     - ``cml_req_issue``
     - ``a_set_hold``
     - Proved
     - same run
   * - B responses of one ID leave in issue order, and no B leaves without an open write
     - ``cml_req_in``
     - ``a_b_order``, ``a_b_for_open_write``
     - Bounded, depth 12
     - 31
   * - The issue stage rules above, inside the front end with its real queues
     - ``cml_req_in``
     - every assertion of ``cml_req_issue`` and ``cml_fifo``
     - Bounded, depth 12
     - same run
   * - No two valid trackers hold the same line, and each CAM look-up matches at most one
     - ``cml_mshr``
     - ``a_one_tracker_per_line``, ``a_cam_one_entry``, ``a_check_one_entry``,
       ``a_alloc_new_line``
     - Proved
     - 85
   * - An allocation takes a free entry and a way no tracker of its set holds
     - ``cml_mshr``
     - ``a_alloc_free_entry``, ``a_free_count``, ``a_alloc_free_way``, ``a_alloc_or_attach``
     - Proved
     - same run
   * - An attach goes to a valid tracker holding fewer than five requests, and every waiting
       request is streamed exactly once, in arrival order, with its own fields
     - ``cml_mshr``
     - ``a_attach_live_entry``, ``a_list_count``, ``a_list_order``, ``a_attach_before_stream``
     - Proved
     - same run
   * - Fill beats of a tracker are written only after its victim op retired, each beat once
     - ``cml_mshr``
     - ``a_vop_retire_once``, ``a_fill_after_vop``, ``a_r_known_fill``, ``a_fill_buffer_room``
     - Proved
     - same run
   * - One AR per fill from memory, WBQ pins released once and before the tracker frees
     - ``cml_mshr``
     - ``a_ar_once``, ``a_ar_stable``, ``a_unpin_once``, ``a_unpin_before_free``
     - Proved
     - same run
   * - A filled tracker frees within the bound below
     - ``cml_mshr``
     - ``a_free_in_bound``, ``a_stream_in_bound``, ``a_wait_budget``
     - Proved
     - same run
   * - Each entry sends exactly one AW and one two-beat W burst and is freed only after its B
       and with no pin
     - ``cml_wbq``
     - ``a_freed_after_b``, ``a_entry_state`` and the per-entry send assertions
     - Proved
     - 57
   * - A pin taken at T1 wins over a B in the same cycle, at most one entry per line is
       forwardable, and a newer entry's AW waits for the older entry's B
     - ``cml_wbq``
     - the pin, forward and same-line assertions of ``cml_wbq``
     - Proved
     - same run
   * - Clean-all and a set/way operation report done only when every WBQ entry of their
       snapshot has its B, and FAIL when one of those B responses is an error
     - ``cml_csr_maint``
     - every assertion of ``cml_csr_maint``
     - Proved
     - 8
   * - A set wins over a controller or sweep clear of the same bank in the same cycle
     - ``cml_blp``
     - ``a_set_wins_clear``, ``a_set_wins_sweep``
     - Proved
     - 124
   * - An own or peer set shows in the tracker the next cycle, and a bit rises only with a
       set and falls only with a clear
     - ``cml_blp``
     - ``a_own_set``, ``a_peer_set``, ``a_rise_has_set``, ``a_fall_has_clear``,
       ``a_reset_empties``
     - Proved
     - same run
   * - With a steady nonzero interval the sweep is due every interval cycles, a waiting sweep
       keeps its count and pointer, and every pointer step clears one bit
     - ``cml_blp_sweep``, ``cml_blp``
     - ``a_sweep_period``, ``a_sweep_step``, ``a_sweep_count``, ``a_sweep_wait``,
       ``a_set_wins_sweep``
     - Proved
     - same run

The proofs of ``cml_fifo`` and ``cml_skid`` use abc pdr, and the issue stage closes by
k-induction at depth 8. The proof of ``cml_req_in`` is bounded at 12 cycles after reset, which
is enough for about five passes and for two writes of one ID to return B behind a full B
queue. Its k-induction did not finish within the 300 s limit, so it runs as a bounded check.

The MSHR proof runs at four trackers with lines of two sets and two tags, the WBQ proof at four
entries and two lines, the maintenance proof at four WBQ entries and a four-step walk, all
through the ``TRACKERS``, ``ENTRIES``, ``WBQ_SIZE`` and ``WALK_STEPS`` parameters. The tracker
proof runs at full size (256 banks). The MSHR, WBQ and maintenance proofs close by k-induction
at depth 3 or by abc pdr, and the tracker proof by k-induction at depth 4.

The free bound of a tracker is ``TRACKERS`` x (5 + ``MSHR_REQS``) cycles once both fill beats
are written, counting only cycles in which the data-op queue has at least five free slots:
320 cycles in the build and 40 in the proof. A completion waits at most five cycles for a long
pass already on its set and then pushes at most five ops, and the round robin lets at most
``TRACKERS`` - 1 other completions go first.

Environment limits
~~~~~~~~~~~~~~~~~~

The assumptions exclude only what the neighbours of each unit never do.

- ``cml_fifo``: the user never pushes a full FIFO without a pop and never pops an empty one.
- ``cml_skid``: none beyond the reset in the first cycle.
- ``cml_req_issue``: a queue head and a maintenance request keep their fields until taken,
  and the entry behind each queue head, or the step behind the maintenance head, becomes the
  head when the head is taken.
  Slots open only in even cycles of the stage's own phase. A miss is reported only at T1 of
  the read issued in the cycle before, and a release only for an ID whose miss is pending.
  Busy and stream sets, merge-full, set-full and all credit counts are free inputs.
- ``cml_req_in``: the AXI4 master holds AR and AW until they are accepted, and the
  initialization flag stays set once set, and the maintenance sequencer holds its offer until
  it is accepted. The write data buffer is a black box: its oldest complete burst and the
  complete burst behind it stay offered until the AW queue takes the oldest, the one behind
  then becomes the oldest, the two are in different entries, and no burst is offered before
  initialization is done. W data, the buffer's read port and the buffer's own assertions are
  outside this proof and are checked in simulation only. The tag pipeline returns one B per write at W in pass order,
  OKAY for a supported write and SLVERR for an unsupported one, and keeps at most two writes
  in flight.
- ``cml_mshr``: passes start in even cycles on a set with no pass in flight and no completion
  streaming, read the CAM at T1 and allocate or attach at W, and a long pass closes the next
  issue slot. A miss takes a way that is not reserved. The data unit, memory and WBQ follow
  their port rules (one victim-op retire per allocation, R beats only for an AR sent, one
  tracker at a time filling from a WBQ entry). Fill and forward data are zero because no
  property reads them. The FIFO and skid properties are taken as proved by their own proofs.
- ``cml_wbq``: pins come from a T1 look-up that hit, one tracker at a time fills from an entry
  and unpins it after both beats, and the AXI4 slave answers a write after its AW and whole W
  burst. The beat banks and the decoder are cut out, so read data and its error flags are free
  inputs, and data correctness on W rests on simulation.
- ``cml_csr_maint``: a GO is passed on only while both operations are idle. The tag pipeline
  accepts an offer when its pass issues and returns results in pass order at W, a write-back
  step takes a WBQ entry at its W, and an entry's B report comes in the cycle its occupied bit
  drops.
- ``cml_blp``: every input is free after the reset in the first cycle.


Canmore-LLC design review
=========================

Before design work started, the slice plan was given, with the specification, to reviewers who
had no part in it. They worked concrete cases through the plan, recomputed its budgets and
reported only faults they could show with a failing case. Rows DR1 to DR14 are their findings,
each with the fix now in the design.

Rows DR15 to DR17 came later, from working further cases through the refined plan on paper.
Their fixes held for the plan and are in the design as built, and the tests in their rows
check them.

Rows DR18 to DR20 were found after the plan. DR18 is a rule that writing the protocol models
decided (see the protocol models document, section Decisions the specification must state).
DR19 is a deadlock that the unit testbench of the register block found in the first version of
the maintenance sequencer. DR20 is a case of the bank-aware search that was accepted and stated
in the interface specification when the search was built.

Rows DR21 to DR24 are the review of the early return of read misses (reads served from
their fills), made the same way on the change's documents before its tests were written. DR21
and DR22 were found in the change's first statement and were fixed in its design before any
RTL. DR23 and DR24 were fixed in the documents. Rows DR25 to DR27 are the review of the
sweep that clears through its channel's decode (the area change of the bank tracker). Its
other finding, that the top-level reference model still swept without waiting, was fixed in
the model before the change landed.

The last column names the test or make target that checks the row. Tests are named as in the
test list, and each is described in the test plan. A row is closed only when its test passes.

The tests of DR4, DR10 and DR13 fail when their figure is outside the limit that the test
plan gives.

.. list-table::
   :header-rows: 1
   :widths: 6 36 7 31 20

   * - Row
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR1
     - A clean victim way still has a read queued on it (a hit or MSHR replay behind a stalled
       R channel, or a clean-and-invalidate victim read). A miss takes the way, and its fill,
       which bypasses the data-op queue, lands first. The old read returns the new line, or
       the new data is written back to the old address.
     - high
     - Every allocation queues a victim op (victim read or fence) and the fill beats of the
       reserved way wait until it retires.
     - ``victim_fence_r_stall``, ``random_backpressure``, ``cml_mshr_tb``
   * - DR2
     - An MSHR chooses WBQ entry E as its fill source while E waits for B. The B comes before
       the MSHR reads E, E is freed and reused, and the line is filled with another line's
       data.
     - high
     - The filling MSHR pins E, and E is freed only when its B has returned and the pin is
       clear.
     - ``wbq_pin_b_race``, ``cml_wbq_tb``
   * - DR3
     - Line X sits in entry E, unsent. It is refilled from E, written and evicted again, and
       E's data is replaced in place. That races with E's AW and W and with forwards, so
       memory or a reader gets older data, or a write-back is lost.
     - high
     - No replacement in place. The second eviction takes a new entry, the older entry stops
       forwarding at once, and the new AW waits for the older B.
     - ``evict_refill_reevict``, ``cml_wbq_tb``
   * - DR4
     - Same-ID reads are held until the older read's decision, so an all-hit stream of one ID
       runs at one read per four cycles.
     - medium
     - For a hit the hold ends at T1, because its data op is in pass order from then on.
     - ``same_id_hit_stream`` (R busy at least 90%)
   * - DR5
     - A WRAP read from beat 1 followed by an INCR read wants bank 0 twice in one cycle.
     - low
     - An op starts only when its first bank is free.
     - ``wrap_incr_alternate``, ``cml_data_tb``
   * - DR6
     - Clean-all reports done while a line that was DIRTY at its start sits in a WBQ entry,
       evicted by traffic during the walk, with its AW stalled.
     - high
     - At the end of the walk the occupied WBQ entries are recorded, and done waits for all
       of their B responses.
     - ``clean_all_aw_stall`` (the walk ends while the line's AW is stalled, and done waits
       for its B), ``random_maintenance``, ``cml_csr_maint`` proof in ``make formal``
   * - DR7
     - An uncorrectable word is written back with its strobe low, memory keeps stale data,
       and a later miss returns it with OKAY.
     - high
     - Poison travels on WUSER and RUSER, one bit per 64-bit word. Poisoned words read back
       as SLVERR.
     - ``poison_roundtrip``, ``fill_errors``, ``wb_single_bit_error``
   * - DR8
     - The slice is reset with W beats, R data or B responses outstanding on the master port,
       and stale beats and responses land in new transactions.
     - high
     - The AXI and APB peers reset with the slice, as AMBA requires for both ends of an
       interface, the specification says so, and the master port issues nothing until the
       initialization is done.
     - ``reset_mid_traffic``, ``reset_during_init``, ``reset_first_access``,
       ``no_accept_in_reset_init``, ``reset_apb_mid_access``, ``reset_hints_ignored``
   * - DR9
     - A timeout below 256 cycles gave a sweep interval of zero.
     - low
     - The register holds the interval per tracker bit, and 0 disables the sweep.
     - ``sweep_register``, ``apb_registers``, ``sweep_clears``, ``cml_blp_tb``
   * - DR10
     - A read held for its ID blocks the AR queue head, so a read of another ID that would
       hit waits out a miss. With random IDs and about 17 misses pending, reads issue at about
       0.23 per cycle.
     - high
     - A four-entry ID wait buffer takes ID-held reads off the queue head and keeps per-ID
       order.
     - ``random_id_miss_mix`` (issue rate above the failing case's 0.23),
       ``id_wait_buffer_full``, ``cml_req_in_tb``
   * - DR11
     - Tracker, hash and eight search lanes were estimated at 9 to 10% of standard-cell area,
       against the 4% target.
     - high
     - Four lanes with a four-cycle beat for passes that need bank IDs, and the mask
       registers in ``cml_csr``. The estimate is still near 5%, so area is measured per
       hierarchy at the first synthesis.
     - ``make synth`` area report: 3.54% at the fourth attempt.
   * - DR12
     - WBQ data in one single-port macro needs four accesses per eviction (two beat writes,
       two W reads) in a two-cycle pass.
     - high
     - WBQ data split into two beat banks. The data array banks were rechecked: misses at the
       12.8 GB/s share fill them exactly, and a DIRTY miss comes at most once per four-cycle
       beat.
     - ``eviction_heavy`` (forwards counted, at least one required; write-back throughput
       measured with no limit, because none is stated)
   * - DR13
     - An MSHR lives about 73 cycles, so 32 trackers carry only 11.2 GB/s at 150 ns of memory
       latency.
     - medium
     - The AR leaves at W, and only the fill beat write waits for the victim op. The figure is
       stated against the 150 ns total miss latency. The replayed read of every clean miss
       filled the beat banks, so the first read of a miss is now served from its fill (DR21
       to DR24).
     - ``miss_stream_bandwidth_ids`` (distinct IDs, slave R busy at least 90% of its steady
       window, 28.8 bytes a cycle)
   * - DR14
     - T1 ran SECDED, then the lane hash, the 256:1 select and the key compare after the
       macro read, about 2.3 to 2.7 ns.
     - medium
     - Lanes use raw tag bits in parallel with SECDED and skip ways with a nonzero syndrome.
       The long beat spreads the lanes over four cycles.
     - ``make synth`` timing at 400 MHz, slow corner. Met: worst slack +577 ps before
       placement.
   * - DR15
     - A miss hits WBQ entry E in its lookup, and E's B arrives in that same cycle. E is freed
       and reused before the MSHR pins it at W, so the fill reads another line's data.
     - high
     - The lookup pins E in its own cycle, with priority over a B in that cycle, and hands
       the pin to the MSHR at W.
     - ``wbq_pin_b_race``, ``cml_wbq_tb``
   * - DR16
     - The end of a set/way clean was not defined, so software could reset the slice while the
       cleaned line was still on its way to memory.
     - medium
     - ``BUSY`` stays set until every WBQ entry occupied when the step completed has had its
       B.
     - ``setway_busy_until_b``
   * - DR17
     - An error response to a write-back drops the line with no trace.
     - medium
     - The B error is logged as uncorrectable with the line address and raises the interrupt
       if enabled. Clean-all and set/way operations waiting on that entry report failure.
     - ``wb_bresp_error``
   * - DR18
     - A read misses on A, and a write to A attaches to the MSHR before the fill. If the
       attach leaves the reserved way CLEAN, the way holds data that memory lacks, and a later
       eviction drops it without a write-back.
     - high
     - A write that attaches to an MSHR makes the reserved way DIRTY in its own pass, and a
       partial-write miss allocates its way DIRTY. The way is reserved, so it cannot be a
       victim before the write is merged.
     - ``make model``, ``mshr_merge``
   * - DR19
     - Every outstanding maintenance step is answered with ``retry``. The first version of
       the sequencer then offered nothing again, and ``BUSY`` stayed set for good.
     - high
     - Retried steps go to a retry queue and are offered ahead of new steps. A new step is
       offered only while the retry queue has room for every step in flight.
     - ``cml_csr_tb``
   * - DR20
     - The RRIP victim, or the way of a maintenance step, is DIRTY, lies in ways 0 to 3 and
       has a corrected error in its tag entry. The T1 lanes hash the stored bits, so the
       tracker test, the tracker set and the hint can use the bank of the uncorrected tag.
     - low
     - None. The hint steers only which line is evicted, so the error costs performance and
       never data. The interface specification states it.
     - ``ecc_tag_errors``
   * - DR21
     - Order within an ID across the two R sources. Slave RREADY is low. Read A (ID 5) hits
       and its beats wait in the R output buffer behind another ID's burst. Read B (ID 5)
       misses right after A's T1, which the DR4 rule allows, and its fill arrives at once. If
       B's burst may leave at the next burst boundary, B overtakes A. The same holds with A
       unsupported, with B filled from the WBQ, and for a later hit C of ID 5 once B's hold is
       released.
     - high
     - One queue of tokens holds the R order. An array burst takes its token when its op
       starts, and a burst from a fill takes its token when it is committed to R, which is
       after its victim op has retired. The read ID hold is released at the commit.
     - ``fwd_id_order``, ``cml_data_tb``
   * - DR22
     - A burst from a fill that sends its first beat and holds R for the second deadlocks. The
       memory offers another fill's beat first, whose victim op waits behind a hit op that
       waits for room in the R output, which waits for the held burst. No bound on the hold
       can be stated.
     - high
     - A burst is sent only when it is whole and committed. A fill beat waits for a place only
       while a committed burst holds one. When every place holds an uncommitted burst, the
       read is served from the array after the fill, like a waiting read.
     - ``fwd_early_places``, ``fwd_r_backpressure``, ``cml_data_tb``
   * - DR23
     - With more than four reads outstanding, a read that allocates an MSHR can be refused a
       place and replayed. Its poisoned beats then add an ``ERR_DATA_UE`` that a read served
       from its fill does not log, so the error counts of one injected error are not exact.
     - low
     - The interface specification states the range: counts are exact with at most four
       reads outstanding, and beyond that a replayed read adds one uncorrectable event per
       bad beat.
     - ``fwd_fill_errors``, ``fwd_errors_deep``
   * - DR24
     - The work order's figure (90% of R cycles, 28.8 bytes a cycle) is met with distinct IDs,
       but the random-ID miss stream was estimated at 27.88 bytes a cycle, and the text did
       not say which stream the figure covers.
     - low
     - The test plan states that ``miss_stream_bandwidth_ids`` holds the limit and that the
       random-ID stream is printed with no limit, because same-ID waits are outside the
       target.
     - ``miss_stream_bandwidth_ids``, ``miss_stream_bandwidth``
   * - DR25
     - A controller whose clear input is valid in every cycle makes the sweep wait for good,
       in every channel, because the pointer stops on a bit of that channel. The stated age
       bound (256 x ``INTERVAL`` plus one cycle per wait) is then unbounded, and stale marks
       pile up until the RRIP victim stands.
     - medium
     - None in the RTL. Each subchannel of the project's controller clears at most every
       second cycle, but the controller merges its two subchannels into one clear a cycle, so
       its clear stays valid in every cycle for as long as both subchannels keep issuing, every
       second cycle, a write that is the last one pending to its bank. Each wait then lasts
       until that run ends, at the latest at the next refresh of either subchannel while
       refresh is enabled, so the slice alone gives no bound in cycles. Only performance is at
       stake, never data or progress. The case is listed in the known issues.
     - ``cml_blp_tb`` (``a_sweep_wait``), ``hint_sideband``
   * - DR26
     - The test plan and ``sweep_register`` checked a clear within 256 x ``SWEEP`` cycles,
       which the specification no longer promises once the sweep can wait.
     - low
     - The test adds the cycles in which the reference model saw the sweep wait.
     - ``sweep_register``
   * - DR27
     - The specification did not say in which cycle a written ``INTERVAL`` is first used, so
       a model that sees only the ports could place every later sweep step one cycle off.
     - low
     - The interface specification states it: from the cycle after the APB access cycle, and
       the interval count is not reset by the write.
     - None directed. The top-level model reads the register's output inside the slice.

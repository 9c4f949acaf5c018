DDR5 memory controller design review
====================================

Before design work started, the controller's architecture was given, with the requirements and
the slice's master-port, bank-hash and clear definitions, to reviewers who had no part in it.
They worked concrete cases through it and reported only faults they could show with a failing
case. Rows MC1 to MC10 are their findings, each with the fix now in the architecture.

Rows MC11 to MC24 come from the same kind of review of the team's plan: the interface
specification, the unit boundaries of the microarchitecture and the shared types. It was made
while the units were being written, by a reviewer who had no part in the plan and read no RTL.
Each row was then fixed in the RTL or in the specification, as its fix column says.

Rows MC25 to MC30 are faults that the designers and the top-level tests found while the second
half (marking, scrub, refresh management, back-off and updates) was built. They were not found
by a separate review, and the second half's plan has not had one.

Rows MC31 to MC36 are faults found after the second half was built, by random top-level traffic
at low age limits and with long row timings, and by checking the whole-subchannel commands and
the DFI reset against the timing rules. The fixes of MC31 to MC33 were then given to a
reviewer with no part in them, who worked cases through them and found MC34 and MC35 with
probes that are now top-level tests. MC36 was found by the top-level test of MC35. The fixes of
MC34 to MC36 have had no such review.

Row MC37 was first listed as a weakness found by reasoning and then shown by a directed test.
Its fix was given to a reviewer with no part in it, who found no fault in the new order. The
same reviewer found MC39 and MC41 with probes, and the fault of MC38 by reasoning, which an
adversarial top-level test written from the specification then showed. Another such test
found MC40. The fix of MC38 was given to a second reviewer with no part in it, who found no
fault that could be shown.

MC39 was then fixed in the host. MC40 and MC41 were faults of the specification's bound on a
read's wait, which was rewritten. While it was rewritten, analyses of the RTL found MC42 with
probes and the row-timing part of MC43 by reasoning, and a reviewer with no part in the new
text found the parts of MC43 on other banks' commands and the start of service. MC42 is not
fixed in this release and stands in the known issues.

The last column names the test that checks the row, as named in the test list and described in
the controller's test plan. A row is closed only when its test passes. Rows whose feature is
not built in this release say so in the last column.

.. list-table::
   :header-rows: 1
   :widths: 6 36 7 31 20

   * - Row
     - Failing case
     - Severity
     - Fix
     - Test
   * - MC1
     - Scrub, or a demand read with write-back, reads line L. A host write to L is accepted,
       gets B and issues before the read's data returns. The corrected old data is then
       queued and overwrites the host's write. With one failed, unmarked device every read
       corrects, so the window is hit constantly.
     - high
     - The controller keeps the lines of write-back reads in flight. A host write accepted
       for the line after the read issued cancels the write-back.
     - ``mc1_scrub_write_race``
   * - MC2
     - Read R of L is marked to be served from write-queue entry k. R waits (write mode, no
       return line, an older read of its ID). k's WR issues, k is reused for line L', and R
       copies L' data with OKAY.
     - high
     - Each entry counts the reads that will copy it. Its WR may issue, but the entry is not
       reused until they have copied.
     - ``mc2_forward_entry_reuse``
   * - MC3
     - A port streams full-line writes. Each freed entry refills at once, the occupancy never
       falls to 8, the drain never ends, and reads (read-modify-write reads included) wait
       without bound.
     - high
     - A drain also ends when the oldest waiting read reaches its age limit. AW backpressure
       absorbs the excess.
     - ``mc3_write_stream_read_bound``
   * - MC4
     - ACT placed in phase 3 of cycle n. A row-hit RD in phase 0 of cycle n+1 lands on the
       ACT's second CA clock, and the DRAM decodes a different command.
     - high
     - A two-clock command in phase 3 reserves phase 0 of the next cycle, in the scheduler and
       the DFI encoder.
     - ``mc4_phase3_two_clock``
   * - MC5
     - With eight return lines, a line lives from RD issue to the second R beat, about 14
       cycles plus the PHY read latency, so with any realistic PHY latency eight lines cap R
       below the bandwidth target.
     - medium
     - Sixteen lines per subchannel. The specification states the PHY latencies of the
       targets.
     - ``mc5_stream_max_phy_latency``
   * - MC6
     - A poisoned word plus a single-symbol error on an unmarked device decodes as a clean
       correction for 9 of 255 error values of that symbol. The poison is lost, and a scrub
       write-back makes the loss permanent.
     - medium
     - The claim that poison always decodes as uncorrectable is corrected. The specification
       states the rate. With the device marked, poison is kept.
     - ``mc6_poison_rate``
   * - MC7
     - The plan said other speed bins run by reprogramming. DDR5-3200 is the lowest bin, so
       any other bin at 1:4 needs a controller clock above 400 MHz.
     - low
     - The claim is corrected. Timing stays in register fields.
     - The timing tests with non-default register values.
   * - MC8
     - The plan said any two-device error is detected with a mark. With one erasure and two
       check symbols, only an error on the marked device plus one other device is detected.
     - medium
     - The claim is corrected to the marked device plus one other.
     - ``mc8_marked_plus_one``
   * - MC9
     - A PHY update granted while four refreshes are postponed lets a refresh interval pass
       during the update and the owed count reach five. An alert back-off deadline inside the
       update fails the same way.
     - high
     - A refresh owed at the limit and an RFM owed by a back-off deadline issue before an
       update is granted.
     - ``mc9_update_limits``
   * - MC10
     - Scrub reads at the lowest priority fill both kept read-queue entries, and a partial
       write's merge read cannot enter while host reads wait for that merge.
     - high
     - One kept entry for read-modify-write reads and one for scrub reads.
     - ``mc10_scrub_rmw``
   * - MC11
     - ``t_phy_wrlat`` is 41 and a drain issues a WR every two cycles. The DFI unit's store of
       eight write beats then holds nine, a later beat overwrites one still needed, and wrong
       data is written with good check symbols.
     - high
     - The specification gives ``t_phy_wrlat`` the range 16 to 36, which the store covers. A
       value outside it fires an assertion in simulation.
     - ``cml_mc_dfi_tb`` places write data at several ``t_phy_wrlat`` values. No test writes a
       value outside the range.
   * - MC12
     - ``t_rddata_en`` is 255 and the PHY read latency 64 nCK, with a stream of partial writes
       to one row. Merge reads issue two cycles apart and 41 read tags are outstanding, so the
       DFI unit's tag queue of 19 overflows.
     - high
     - The specification gives ``t_rddata_en`` the range 4 to 48. A tag then lives at most 31
       cycles, so at most 16 are outstanding (the arithmetic is in the DFI unit section).
     - None beyond the range. The tag queue's overflow assertion runs in every simulation.
   * - MC13
     - Software clears ``normal`` with reads queued. The scheduler served the queues only in
       normal mode, so the reads never issued, and the refresh clock stopped with them.
     - high
     - The scheduler serves the queues whenever the DFI is ready, and refresh goes on once
       normal mode has been entered.
     - ``cml_mc_sched_tb`` (normal mode cleared with reads, writes and a partial write queued)
   * - MC14
     - A tight loop of software MRW commands keeps its command ahead of a refresh owed at the
       limit, so a fifth refresh falls due, and holds host reads out without bound.
     - high
     - A refresh owed at the limit and a read past its age limit go before a software command.
     - ``cml_mc_sched_tb`` (MRW loop with four refreshes owed, and with reads at their limit)
   * - MC15
     - Reset comes while a read burst is half returned and the PHY is not reset. The remaining
       valid phases are taken as words of the next burst, and every later read is shifted.
     - high
     - The specification requires the PHY to be reset and initialized with the controller,
       and the DFI unit drops valid read phases while no read is outstanding.
     - ``cml_mc_dfi_tb`` (stray valid phases after a reset)
   * - MC16
     - A read is forwarded from entry e, and a stream of one-beat writes merges into e. Each
       merge keeps e's data incomplete, so the read and its return line wait for as long as the
       stream lasts.
     - medium
     - A write to a line whose newest entry has a waiting forwarded read is held at intake until
       that entry's data is complete.
     - ``cml_mc_wrq_tb`` (copy under a stream of merges)
   * - MC17
     - A forwarded read's copy waits behind line writes of the data buffer, which a stream of
       merges to another line keeps busy. The read heads the return ring, so no later read
       returns.
     - medium
     - Copies go ahead of line writes in the data buffer. WR data reads still go first.
     - ``cml_mc_wrq_tb`` (copy ahead of line writes)
   * - MC18
     - Long SLVERR bursts (AxLEN 255) issued ahead of a read put 1,536 R beats in front of it,
       above the stated bound on a read's wait.
     - medium
     - The bound gains a term for the R beats of error bursts ahead of the read.
     - The bound tests send no error bursts, so the term is not measured.
   * - MC19
     - A read forwarded from the youngest of 48 partial writes to one bank waits for all 48
       merge reads, which the stated bound does not count.
     - medium
     - An entry with a waiting forwarded read offers its merge read ahead of entries without
       one. Row MC34 gives that merge read its place at the age limit.
     - ``cml_mc_wrq_tb`` (merge read of a read's entry first)
   * - MC20
     - ``t_rddata_en`` is 2. The DFI unit raises the read enables at the earliest one cycle
       after the command, so they come late.
     - low
     - The specification gives the range 4 to 48 (see MC12).
     - None beyond the range.
   * - MC21
     - Software issues a REFab while four refreshes are already pulled in, so the owed count
       would have to go below its floor.
     - low
     - The specification tells software not to do this. The count saturates, with an
       assertion.
     - ``cml_mc_sched_tb`` (software REFab past the pull-in limit)
   * - MC22
     - Software clears ``DFI_CTRL.dfi_reset_n`` in normal mode while reads wait. Commands are
       then driven with ``dfi_reset_n`` low.
     - low
     - The specification tells software not to do this. The controller does not guard it.
     - None.
   * - MC23
     - ``DRAIN.high`` is written above 48, so a drain never starts and a write can wait for
       AWREADY without bound under a steady read stream.
     - low
     - The specification tells software to keep ``high`` at most 48 and above ``low``. The
       controller does not guard it.
     - None.
   * - MC24
     - The plan had no section for the host unit, so the one cycle that each idle-read target
       leaves it could not be checked.
     - low
     - The host unit section of the microarchitecture gives its cycles.
     - ``idle_read_latency``
   * - MC25
     - A scrub read that counts as old ends drains and goes before row hits, so the lowest
       priority read holds out host reads.
     - medium
     - The scrub entry never counts as old.
     - unit ``cml_mc_rdq_tb``
   * - MC26
     - A demand write-back judged per beat queues one line twice, counts two drops for one
       read, or asks for a line whose other beat holds a detected word.
     - low
     - A host read is judged once over both beats, and a line already queued or in flight is
       not asked for again.
     - unit ``cml_mc_scrub_tb``
   * - MC27
     - Read-modify-write reads are not limited in number once the kept entry frees at issue.
       Several merge landings back to back, while write data and copies hold the buffer port,
       overflow the write queue's op queue. Found by ``mc1_scrub_write_race`` with a failed
       device.
     - high
     - Each merge read in flight owns an op slot from its request until its data lands, and
       intake counts those slots.
     - ``mc1_scrub_write_race``; the unit case ``check_rmw_landing_burst`` does not fail on
       the old RTL (known issue)
   * - MC28
     - Each patrol start counted its interval from the actual start, so every wait of the
       lowest-priority read moved all later starts and a pass took longer than its period.
     - low
     - Due times fall every interval from the enable, and up to 15 owed starts are worked off
       as soon as the subchannel is free.
     - ``scrub_patrol``, unit ``cml_mc_scrub_tb`` (``check_patrol_catch_up``)
   * - MC29
     - A back-off needing two or four RFMab at the default tRFMab cannot fit a 72-cycle
       window, and a refresh still in its tRFC at the alert delays the first RFM past the
       deadline.
     - medium
     - The specification states the deadline with an extension for a running all-bank hold and
       for update-window cycles, and that several RFMab per back-off need a shorter
       ``t_rfmab``.
     - ``backoff_drain``, unit ``cml_mc_sched_tb``
   * - MC30
     - At the reset timing the PHY update acknowledge can come 261 cycles after the request,
       above the 256 first written as the reset ``phyupd_resp``.
     - low
     - The reset value is 512, and the specification states the acknowledge bound with and
       without PRAC.
     - ``dfi_updates``, ``mc9_update_limits``
   * - MC31
     - At AGE_LIMIT 32, a read of ID 4 past its age limit waits for an older read of ID 4 that
       is served from a partial write, while that write's merge read goes to the same bank and
       another row. The waiting read holds back the merge read's RD, and a third read past its
       limit keeps closing the merge read's row. No RD or WR issues again.
     - high
     - A read that waits for an older read of its ID holds back no column command to its bank
       until that read has issued. The write queue counts only complete entries as old, so it
       has no such wait.
     - ``age_forward_merge``, ``age_random``, ``long_timing_random``, unit ``cml_mc_rdq_tb``
       (``check_merge_behind_id_wait``)
   * - MC32
     - A refresh falls due 8 nCK after an RDA and 34 nCK after its ACT, and its PREab goes out
       before the bank's auto-precharge point (tRAS 52). Likewise a PHY update is acknowledged
       48 nCK after a WRA, before its write recovery ends. The scheduler took a bank as closed
       from its RDA or WRA.
     - high
     - PREab waits for the PRE readiness of every bank, open or closed by RDA or WRA, and the
       update grant and the controller update request wait until every bank has passed its
       precharge point.
     - ``refresh_after_rda``, ``sw_preab_after_rda``, ``phy_update_after_wra``, unit
       ``cml_mc_sched_tb``
   * - MC33
     - In init mode, ``DFI_CTRL`` is written to 0x2 (``dfi_reset_n`` low) and an MRW is then
       written to ``SW_CMD``. The MRW is driven with ``o_dfi_reset_n`` low and its slot frees,
       so the DRAM never sees it. Refresh and RFM read the same readiness.
     - medium
     - The scheduler chooses no command while ``DFI_CTRL.dfi_reset_n`` is clear, and
       ``o_dfi_reset_n`` is registered once, so the last command chosen before the reset is
       driven ahead of it.
     - ``sw_command_dram_reset``, unit ``cml_mc_sched_tb``
   * - MC34
     - Partial writes to rows 200, 300 and 500 of bank 9 under a stream of row hits to row 333,
       then a read served from the third. Each merge read loses to the row hits until it
       reaches its own age limit, so at AGE_LIMIT 1024 the read waits 3,133 cycles against a
       bound of 2,018.
     - medium
     - While a forwarded read past the age limit waits, the kept merge read counts as past the
       limit and stands just behind that read in the age order, for precedence and for holding
       its bank.
     - ``forward_merge_behind_hits``, unit ``cml_mc_rdq_tb`` (merge read behind a hit stream)
   * - MC35
     - In init mode with bank 9 open, ``DFI_CTRL.dfi_reset_n`` is cleared. A PHY update then
       asks for a PREab, which may not issue in DRAM reset, so the acknowledge never comes
       while the reset lasts. Reads queued across the reset later send RD to bank 9, which the
       DRAM has closed.
     - medium
     - The DRAM reset closes every bank. In every cycle with ``dfi_reset_n`` low the scheduler
       clears its open rows and sends a PRE of all banks to the queues, so their row-hit flags
       drop, and the refreshes held for an update grant are cleared.
     - ``phy_update_in_dram_reset``, ``reads_across_dram_reset``, unit ``cml_mc_sched_tb``
   * - MC36
     - With the fix of MC35, reads on the DFI when the DRAM reset falls lose their data, while
       their tags stay in the DFI unit's tag queue. The data of later reads is matched to the
       old tags, and five reads never complete.
     - high
     - ``o_dfi_reset_n`` falls only once no read command is registered and the tag queue is
       empty.
     - ``reads_across_dram_reset``, unit ``cml_mc_dfi_tb``
   * - MC37
     - At AGE_LIMIT 16, one-beat partial writes go to 48 rows of one bank, then 20 reads of 20
       other rows of that bank, a read R of the 48th write's line and reads of the 1st to 47th
       writes' lines. The write queue offers the merge read of the oldest entry with a waiting
       forwarded read, whatever the age of that read, so the later reads put 41 merge reads
       ahead of R's. R completes 1,267 cycles after its AR handshake against a bound of 1,010.
     - medium
     - Entries with a waiting forwarded read offer their merge reads in the order in which
       their first reader was counted, and the other entries follow, oldest first. A queue of
       30 entry numbers in the write queue's pick keeps that order.
     - ``merge_order_bound`` (seeds 1 and 2), unit ``cml_mc_wrq_tb``
       (``check_rmw_first_read_order``)
   * - MC38
     - With tRCD 40, tRP 60, tRAS 190, tRC 250 and AGE_LIMIT 16, a read R is served from the
       last of 28 one-beat partial writes to rows of four banks in turn, behind reads of the
       other 27 entries and with two refreshes in its wait. After each merge read's RD the kept
       entry is empty, and a younger read ACTs another row of the next merge read's bank, which
       then pays PRE at that ACT plus tRAS and its own ACT at plus tRC. R completes 2,492 cycles
       after its AR handshake against the bound of that time, 2,488.
     - medium
     - The write queue sends the bank of its next merge read, registered: the request
       register's entry, or else the entry its order picks. While a forwarded read past the age
       limit waits, host reads younger than it and the scrub read give no command to that bank.
       The kept entry now also holds its bank against a scrub read younger than that read.
     - ``merge_gap_banks`` (seeds 1 to 7), unit ``cml_mc_rdq_tb`` (``check_next_merge_bank``),
       unit ``cml_mc_wrq_tb`` (next merge read against the model)
   * - MC39
     - At AGE_LIMIT 2,048, row conflicts in bank 0 keep a drain going while port 0 sends 30
       reads of bank 12 and then a read R of another row of bank 12. The host takes R on AR
       while the 30 host entries are full, and R's age counts only from its push, once the
       first of the 30 has issued. R must reach the age limit a second time, and its wait
       passes the bound of that time, 3,042 cycles (2,018 at AGE_LIMIT 1,024), where the
       watchdog stops the test.
     - medium
     - ARREADY is low unless the read queue has a host entry free for the read in the next
       cycle: one with the AR register empty, two with its read being pushed. Every read
       enters the queue in the cycle after its AR handshake, and its age counts from there.
     - ``age_ar_hold`` (seeds 1 and 2), unit ``cml_mc_host_tb`` (``test_ar_space``), unit
       ``cml_mc_rdq_tb`` (``check_host_space``)
   * - MC40
     - With tRC 250, tREFI 1,560 nCK and tRFC 256 nCK at AGE_LIMIT 16, row hits keep three
       refreshes postponed when a read served from a partial write starts its wait. One
       refresh is then due every tREFI, and six fall into a wait of about 2,400 cycles, while
       the bound of that time allowed two. R's wait passes that bound, 2,380 cycles, where the
       watchdog stops the test. A refresh can also cost more than tRFC + tRP: an ACT issued
       just before the refresh is due loses its row, and the REFab waits its row cycle (126
       cycles against 79 in a probe at tREFI 1,512 nCK).
     - low
     - Specification (Performance, "Bound on a read's wait", whose terms Y, F and Q these
       are): the bound counts n refreshes, the smallest n from 2 up with n >= 2 + floor(4 x B
       / t_refi), each at F = ceil((t_rfc + Y) / 4) + 1 cycles, and t_refi must be at least
       4 x (F + ceil(Q / 4) + 2) nCK. The design is unchanged.
     - ``merge_break_refresh`` measures R's wait against the bound
   * - MC41
     - Behind a read R served from a partial write, 30 reads of whole lines in the write queue
       are sent, so that their copies fill the copy path when R's merge read lands. R's last
       beat comes 65 to 68 cycles after its merge RD, beyond the 64 cycles of the bound's last
       term, and a longer PHY read latency adds to that (83 and 84 cycles at a t_rddata_en of
       48 nCK and a PHY read latency of 64 nCK, in a probe).
     - low
     - Specification: the last term is 226 cycles, made of the read latency at the largest PHY
       latencies, the landing and line write of the merge read, sixteen return-buffer lines
       ahead at five cycles a copy, and the cycles in which DRAM or R beats hold a buffer half
       that a copy needs. The design is unchanged.
     - ``merge_gap_tail`` (seeds 1 to 3) measures the time and passes on the bound
   * - MC42
     - A forwarded read issues in a cycle in which its entry's data is ready, and its copy
       asks for the write data port one cycle later. A host write to the line is taken in the
       first cycle in which the data is ready, and merges, so the data is not ready again
       until its line write is done. If every ready cycle also carries a write data read for a
       WR, the copy never gets the port. A probe on a copy of the write queue, with a stand-in
       scheduler that issued one new entry as a WR every four cycles, held a copy for 20,000
       cycles. In the whole controller a probe held a copy for 38 cycles, until the WRs ran
       out.
     - medium
     - None in this release. A copy that asks for the port could hold back host writes to its
       entry, or go ahead of write data reads.
     - None; found by probes outside the test list
   * - MC43
     - The bound on a read's wait charged one tRC for each read ahead and nothing for the
       start of service. When a read reaches its age limit, a WR issued in that cycle holds its
       bank for CWL + 8 + tWR + tRP, and an ACT of another row for a row cycle. Younger reads
       may use other banks while older reads wait, and their ACTs and RDs can hold back an
       older read's ACT by tRRD or tFAW and its RD by tCCD in every row cycle. The bound also
       assumed tRCD + tRTP + tRP and tRAS + tRP at most tRC.
     - low
     - Specification (Performance, "Bound on a read's wait"): the row cycle Y is max(t_rc,
       t_ras + t_rp, t_rcd + C + t_rtp + t_rp, 12) + max(t_rrd_s, t_rrd_l, t_faw) + 4 with C =
       max(t_ccd_s, t_ccd_l), and a term S covers the start of service. The design is
       unchanged.
     - None; found by reasoning and not shown by a test

DDR5 memory controller test plan
================================

We test the controller at its top level against one transaction-level reference model, with a
DDR5 subchannel model behind each DFI interface. The model and the top-level tests are written
from the controller interface specification without reading the RTL. Where a test and the RTL
disagree, the specification decides which one is fixed. The units with the hardest internal
rules also have testbenches of their own in ``dv/unit``.

This document is the plan. A test named here exists only once it is in the repository, and
results, missed targets and failing tests are recorded with the results.

Testbench
---------

The testbench (``cml_mc_tb``) is module-based SystemVerilog with tasks and bus-functional
models. There is one Verilator build. A test is chosen with ``+test=<name>`` and a seed with
``+seed=<n>``. The seed also picks the channel strap, so the address generator runs on every
channel across the seeds.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Component
     - Job
   * - AXI4 masters
     - One per slave port, with 9-bit IDs, WUSER and RUSER. Every supported and unsupported
       shape, random valid gaps, W with or ahead of AW, random or held RREADY and BREADY. Each
       checks its port's protocol rules: B in AW order, each R burst for the oldest read of
       its ID, no interleaving, RLAST on the last beat, stable payloads under backpressure and
       no X on valid, ready or control.
   * - APB master
     - Register reads and writes with the expected PSLVERR.
   * - Subchannel models
     - Two copies of ``cml_mc_ddr5_model``. Each decodes the DFI phases, fails on any broken
       rule of the timing table, a command on a closed or wrong bank, a missed refresh or a
       command on the second clock of a two-clock command, stores data sparsely and returns
       reads at a programmed PHY latency. It injects faults per device, checks refresh
       management and the PRAC back-off, and plays the PHY side of the DFI updates (see
       Subchannel model).
   * - DFI monitor
     - Decodes the commands of both subchannels independently of the models, counts them by
       kind and phase, logs them with bank, row and column, and counts data bus phases for the
       figures.
   * - Reference model
     - Memory contents per line and the expected response of every request (below).
   * - Watchdog
     - Fails the test when no AXI or APB handshake happens for 20,000 cycles with a request
       pending, when a test runs past its cycle limit, and, in the tests that state it, when
       a read waits longer than the bound of the specification.

Addresses are built from a bank group, bank, row and column through the address map of the
specification and the current masks, and decoded back the same way. A request to subchannel
*s* therefore carries bank-ID bit [5] = *s* and the channel strap in bits [7:6]. Rejected
requests are made by setting one of PA[45:37], another channel, the other subchannel or an
unsupported shape.

Every test except ``init_sequence`` starts from the same bring-up task: reset, timing and drain
registers in init mode, ``DFI_CTRL.dfi_reset_n`` and ``init_start``, a wait for
``STATUS.init_complete``, then PREab, MRW of MR0 and MR8 and the two ZQ calibration MPC
commands through ``SW_CMD`` on each subchannel, and finally ``CTRL.normal``. The refresh check
of the models is turned on once ``STATUS.normal`` reads 1.

Every test runs with assertions on, from random initial state (``--x-initial unique
--x-assign unique`` and ``+verilator+rand+reset+2``), on fixed seeds. At its end a test waits
for both ports to go idle and then checks that both models counted no error and that the bank
clears match the WR commands seen on DFI.

Subchannel model
~~~~~~~~~~~~~~~~

The model takes no register values from the controller. A test passes it the values it
programmed, through the tasks below, and every broken rule prints a ``FAIL`` line and is counted
in ``errors()``. The checks of refresh management, back-off and updates use controller cycles,
and cycle *n* is the one whose DFI phases the model samples at its *n*-th clock edge.

Faults act on the read path. The stored burst keeps the data as written, so a later write to
the line replaces the data under the fault and the next read shows the new data with the fault
applied again. A fault hits one line (``line_at(bank, row, col)``) or, when no line is given,
every line of the subchannel, and stays until it is cleared. A fault takes effect at the RD
command.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Task
     - Fault
   * - ``inject_flip(device, beat_mask, pattern, line)``
     - The pattern's four bits of each masked beat are XORed into the device's bits.
   * - ``inject_symbol(device, word, value, line)``
     - ``value`` is XORed into the device's symbol of word ``word`` (low nibble in beat 2w, high
       nibble in beat 2w+1). A word of -1 or a value of 0 is drawn again at every read, the
       value from 1 to 255.
   * - ``inject_failed_device(device, line)``
     - Every beat of the device returns random bits at every read. ``fail_device(device)`` does
       this on every line.
   * - ``inject_stuck(device, mask, value, line)``
     - The device's DQ bits set in ``mask`` read as the matching bits of ``value``.
   * - ``clear_faults()``, ``clear_faults_at(line)``
     - Remove every fault, or the faults of one line.
   * - ``flip_bits(bank, row, col, device, beat_mask, pattern)``
     - Flips the stored burst itself, so the error stays until the line is written again.

The plusargs ``+ddr5_fail<s>=<device>``, ``+ddr5_symbol<s>=<device>`` and
``+ddr5_stuck<s>=<hex>`` add a fault on every line of subchannel *s* at time zero. The symbol
error takes a random word and value at every read. The stuck value has one hex digit each for
device, mask and value (``+ddr5_stuck1=3A8`` holds DQ3 high and DQ1 low on device 3).

Refresh management follows the controller's definition. Each bank has an RAA count that an
ACT raises by one (saturating at 1,023), a REFab lowers by ``raa_ref_dec`` on every bank, an
RFMab lowers by ``raaimt`` on every bank and an RFMsb lowers by ``raaimt`` on bank BA of every
bank group, never below zero. The counts always run, and ``set_rfm(enable, raaimt, raammt,
raa_ref_dec)`` turns the RAAMMT check on when the test sets ``rfm_enable``. The model also keeps
the ACT count of every row it has seen and the number of RFMab and RFMsb commands.

In PRAC mode (``set_prac(enable, threshold, abo_window, abo_rfms)``) the model counts ACTs per
row and drives every phase of ``dfi_alert_n`` low from the cycle after an ACT brings a row to
the threshold, or after ``force_alert()``. A threshold of 0 leaves the alert to
``force_alert()``. The first cycle with the alert low is cycle *a*. ACTs are allowed up to
cycle *a* + ``abo_window``. The ``abo_rfms``-th RFMab from cycle *a* on ends the back-off, and
the alert is high from the next cycle. The RFMs reset the PRAC count of every row at or above
the threshold. A second alert waits until the alert has been high for one cycle.

The model plays the PHY side of both DFI updates. ``start_phy_update(hold, type)`` raises
``dfi_phyupd_req`` with the given ``dfi_phyupd_type`` from the next cycle. The request stays high
for ``hold`` cycles from the first cycle of the acknowledge. ``set_phyupd_resp`` gives the
programmed ``phyupd_resp``. The model answers ``dfi_ctrlupd_req`` with ``dfi_ctrlupd_ack``
from the cycle ``delay`` cycles after the first cycle of the request (``set_ctrlupd_delay``, 3
by default, -1 for no acknowledge), and drops it with the request. The refresh check runs
through both kinds of update.

A bank whose RDA or WRA has issued takes no further column command, but the model keeps it open
until its precharge point from the DRAM timing rules. Until then a PRE or PREab must meet the
bank's PRE rules, an all-bank command finds the bank open, and an update window may not open.
The model's PHY raises ``dfi_init_complete`` four cycles after ``dfi_init_start`` and keeps it
high through a DRAM reset (``dfi_reset_n`` low), so that only the controller reset restarts its
init. A DRAM reset clears the mode registers and the bank state, but not the stored data.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Rule
     - Fails when
   * - ``RAAMMT``
     - An ACT reaches a bank whose RAA count is already ``raammt``, with the check on.
   * - ``bank open``, ``tRP``
     - RFMab goes with a bank open or within tRP of a precharge. RFMsb goes so for bank BA of
       any bank group.
   * - ``bank open``
     - REFab, RFMab, RFMsb, MRW, MRR or MPC comes before the precharge point of an RDA or WRA
       to a bank it needs closed.
   * - ``tRAS``, ``tRTP``, ``tWR``
     - A PRE or PREab reaches a bank before its PRE rules are met, also while the bank waits for
       the precharge point of its RDA or WRA.
   * - ``tRFMab``
     - Any command other than deselect or NOP comes less than ``t_rfmab`` after an RFMab.
   * - ``tRFMsb``
     - An ACT to bank BA of any group, or a command that needs every bank idle, comes less than
       ``t_rfmsb`` after an RFMsb of BA.
   * - ``ACT in back-off``
     - An ACT comes after cycle *a* + ``abo_window`` before the back-off has ended.
   * - ``back-off deadline``
     - Fewer than ``abo_rfms`` RFMab have come by the end of cycle *a* + ``abo_window``.
   * - ``phyupd response``
     - ``dfi_phyupd_ack`` is not high by ``phyupd_resp`` cycles after the first cycle of
       ``dfi_phyupd_req``.
   * - ``phyupd ack``
     - ``dfi_phyupd_ack`` is high without a request, or falls while the request is high.
   * - ``phyupd ack held``
     - ``dfi_phyupd_ack`` is still high four cycles after the first cycle with the request low.
   * - ``update bank open``
     - A bank is open, or has its RDA or WRA precharge point later than the cycle's first DRAM
       clock, in the first cycle of ``dfi_phyupd_ack`` or of ``dfi_ctrlupd_req``.
   * - ``init``
     - A command is driven before ``dfi_init_complete`` or in a cycle with ``dfi_reset_n`` low.
   * - ``update command``
     - A command is driven in a cycle with ``dfi_phyupd_ack`` or ``dfi_ctrlupd_req`` high.

``summary()`` returns the counts for a test's result line: RFMab and RFMsb commands, the highest
RAA count and row ACT count, back-offs and the longest time from cycle *a* to the RFMab that
ended a back-off, PHY updates and the longest acknowledge time, and controller updates. Each
also has a function of its own (``raa_count``, ``row_acts``, ``backoffs``,
``longest_backoff``, ``phy_updates``, ``worst_phyupd_ack``, ``ctrl_updates`` and others).

Reference model
~~~~~~~~~~~~~~~

Each line keeps a list of versions. A supported write makes a new version at its AW handshake,
in AW order, by applying its strobed bytes to the newest version. Its B handshake records the
cycle from which the version is the floor of later reads. A read may return any version from
the newest one whose B came before its AR handshake up to the newest one whose AW came before
its last R beat, and it must return that version wholly. Memory that the test has not written
reads as zero in the models, and the model learns a line from its first read when nothing has
written it.

Poison is kept per 64-bit word. A fully strobed word takes its WUSER bit, a partly strobed word
with WUSER set becomes poisoned, and a partly strobed word without it keeps its old poison. A
poisoned word must come back with RUSER set and OKAY, and its data is not compared. Every other
word must come back with RUSER clear and its data. Words corrupted in the models on one device
must come back corrected.

For a line whose reads a test corrupts, the model predicts each word from its own RS(10,8)
code, written from the Chipkill code section of the specification: it encodes the newest
written data (with the poison pattern on poisoned words), adds the symbol errors of the
injected faults and decodes under the subchannel's mark. A clean or corrected word must come
back with RUSER clear and exactly the decoded data, so a miscorrection must return the same
wrong symbol. A detected or poison word must come back with RUSER set. Such a line must be
settled in DRAM and wholly known, and a write to it ends the prediction. Each read of a
predicted line also adds its eight words to the expected counts (``ECC_CE_COUNT``,
``ECC_UE_COUNT``, ``ECC_POISON_COUNT`` and ``DEVICE_CE_COUNT``) and fills the first corrected
and first uncorrectable log if it is free. The stored codewords are also compared with the
reference encoder after writes settle.

Partial writes that merge in the write queue act as one write, and the specification clears
poison when "the write" covers all eight bytes of a word. We therefore accept either outcome
for a poisoned word whose bytes have all been rewritten by later partial writes: RUSER set, or
RUSER clear with the rewritten data.

A rejected request must return AxLEN + 1 beats with the error, zero data and zero RUSER, or
one B with the error after all its W beats. DECERR is expected for another channel or
subchannel and SLVERR for PA[45:37] or an unsupported shape, in the order of checks of the
specification. After a reset the model forgets every line, because queued writes are dropped.

The clear check is coarse. Every clear must name a bank that took a WR or WRA on DFI, and every
bank that took one must see a clear no earlier than 16 cycles before its last WR.

Top-level tests
---------------

Initialization and registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Checks
   * - ``init_sequence``
     - Reset value of every register, PSLVERR on unmapped offsets, the DFI reset and init
       handshake through ``DFI_CTRL`` and ``STATUS``, ``SW_CMD`` with the refused codes 6 and
       7, NOP, MRW, MPC, PREab and REFab on both subchannels with ``SW_STATUS.busy`` and
       ``IRQ_STATUS.sw_done``, and MRR of values just written read back from ``MRR_DATA``. A
       read and a write offered in init mode are not taken until ``CTRL.normal``, and are
       answered after it. An MRR in normal mode, then ``CTRL.normal`` cleared: a new read is
       not taken until normal mode returns.

Requests and ordering
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Checks
   * - ``shapes_and_errors``
     - Every supported shape on both ports as reads and writes (INCR of one line, WRAP from
       either half, one beat from either half, unaligned INCR), with random strobes and
       poison. Every rejected kind (each unsupported shape, PA[45:37], another channel, the
       other subchannel) as read and write, interleaved with good requests of the same ID,
       then again under R backpressure: beat counts, responses, zero data and ID order.
   * - ``same_id_order``
     - Reads of a few IDs over eight rows of four banks mixed with many other IDs and some
       writes, half of the run under R backpressure: each R burst belongs to the oldest
       outstanding read of its ID.
   * - ``forward_merge``
     - A read stream on other banks keeps writes queued. A full-line write, a read of the
       line, a partial write and a one-beat write of the same line, then another read. No RD
       of the line reaches DRAM between its write's B and its first WR, and three writes
       queued before that WR give exactly one WR. Then random reads and writes to eight lines
       per port under R and B backpressure.
   * - ``partial_writes``
     - Partial and one-beat writes over poisoned and clean lines, each read back after its
       B. Poison cleared by a whole-word overwrite and kept by a partial one. Then back-to-back
       partial writes and reads of six lines per port. Every read must finish within the bound
       computed from the registers as they read back.

Queues, scheduling and DRAM rules
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Checks
   * - ``drain_watermarks``
     - A steady read stream with six batches of 44 full-line writes. A run of WR commands
       between reads is a drain. The queue occupancy at the first and last WR of each drain is
       counted from the B handshakes and the WR commands. It must lie within 38 to 44 entries
       at the start (``high`` 40) and within 5 to 10 at the end (``low`` 8). The tolerance
       covers the writes that enter between the scheduler's decision and its command on DFI.
   * - ``refresh_postpone``
     - tREFI 1,000 nCK and tRFC 120 nCK under a read stream on both ports that keeps reads
       waiting. The model checks the obligation, and the test prints the most refreshes owed
       at any REFab, counted from the start of normal mode.
   * - ``timing_rules``
     - Every timing field set away from its default, most of them not a multiple of four,
       under reads and writes that meet row conflicts, bank-group neighbours, four-ACT windows
       and read-write turnarounds, with MRW and MRR between host traffic. The model checks
       every rule. The test prints the closest distance seen for tRCD, tCCD, tRRD, tRC, tRP and
       tRAS, and fails if tRCD, tCCD, tRRD or tRC never came within 200 nCK.
   * - ``command_phases``
     - Five bring-ups with tRCD 25 to 30 and odd tRP, tRRD_S, tCCD_L and tWTR_S, each with
       reads and writes: commands start in phases 1, 2 and 3 and a two-clock command starts in
       phase 3 at least once.
   * - ``chipkill_devices``
     - For each of the ten devices, eight lines per subchannel are written, then one bit, a
       whole symbol or random bits of that device are flipped in every word of the stored
       bursts. Every read returns the written data with OKAY and RUSER clear. Then one failed
       device per subchannel under random traffic.
   * - ``reset_in_traffic``
     - Three rounds of reset with reads and writes outstanding on both ports. A read and a
       write are offered during a following one-cycle reset and held: no ready is high in the
       first cycle after reset and neither is taken before ``CTRL.normal``. Every pool line is
       written and read back after each bring-up.
   * - ``age_forward_merge``
     - ``AGE_LIMIT`` 32, eight rounds on alternating ports. Row conflicts in bank C go ahead of
       a partial write of a line in C, so that its merge read holds the read queue's merge
       entry. A partial write W of line A in bank B then gets its B, a read of A by ID 4 is
       served from W's entry, and a read of ID 4 to another row of B follows. Once the ACT of
       A's row shows on DFI, a read of a third row of B is sent. Every read must finish within
       the bound. A round fails as not reached unless exactly one RD of A (the merge read)
       comes between W's B and the forwarded read's last beat, the ACT comes after the later
       read's AR, the merge RD comes more than ``AGE_LIMIT`` cycles after that AR, and the
       third read's AR comes after the ACT.
   * - ``age_random``
     - ``AGE_LIMIT`` from ``+age_limit`` (32, 16 and 128 in the list). 300 lines per port over
       16 banks and six rows, both ports, eight IDs, R and B always ready. Half of the 6,000
       requests are writes and 40% of the writes are partial, and every pool line is read back
       at the end. Every read must finish within the bound, computed from the timing and
       ``AGE_LIMIT`` registers as they read back, and the longest wait is printed.
   * - ``long_timing_random``
     - As ``age_random`` at the reset ``AGE_LIMIT``, with tRCD 37, tRAS 101, tRC 156, tRP 55,
       tFAW 128, tRFC 835, CL 58 and CWL 56, and the PHY latencies at their reset values (a
       bound of 4,389 cycles).
   * - ``age_ar_hold``
     - ``AGE_LIMIT`` 2,048, and 1,024 with ``+age_limit`` (seed 2). Port 0 sends 48 full-line
       writes to 48 rows of bank 0 and then keeps 16 more writes to further rows of that bank
       outstanding, so that row conflicts keep a drain going. 200 cycles later it sends 30 reads
       of 30 rows of bank 12 and then read R of another row of bank 12, which is offered on AR
       while the read queue is full. Every read, R included, must finish within the bound
       computed from the registers as they read back.

Design-review rows
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 60 14

   * - Test
     - Checks
     - Row
   * - ``mc2_forward_entry_reuse``
     - RREADY held low with 24 reads queued. A write of line L gets its B, a read of L is
       taken, then 100 writes to other lines force a drain and refill the queue. The WR of L
       must issue while the read waits (else the test fails as not reached). After RREADY
       returns, the read returns L's data and every other line reads back.
     - MC2
   * - ``mc3_write_stream_read_bound``
     - 6,000 full-line writes kept queued at the port with 300 reads behind them. Every read
       must finish within the bound of the specification, and the longest wait is printed.
     - MC3
   * - ``mc4_phase3_two_clock``
     - tRCD 27, 31 and 23 with tRP equal to tRCD, so column commands after an ACT in phase 0
       fall in phase 3. Two-clock commands in phase 3 are counted, and the models fail any
       command on a second clock.
     - MC4
   * - ``mc5_stream_max_phy_latency``
     - As ``stream_read_busy`` with a PHY read latency of 64 nCK, the largest of the
       specification's range.
     - MC5

   * - ``mc1_scrub_write_race``
     - Eight rounds of a one-line scrub range over a line with a corrected device. A full-line
       host write of the line is sent in the cycle in which the scrub RD appears on DFI. A later
       read must return the host's data, and at least one write-back must be counted as
       cancelled. Then 3,000 random requests over a 96-line scrub range with a failed device on
       each subchannel, demand write-back on and the scrub interval at 8 cycles, with every line
       read back at the end.
     - MC1
   * - ``mc6_poison_rate``
     - Every word poisoned. Eight rounds of one random single-symbol error in every word of 128
       lines, unmarked: the share returned with RUSER clear against the specification's 9/255.
       Then four rounds with a random device marked and the error on that device: no word may
       lose its poison.
     - MC6
   * - ``mc8_marked_plus_one``
     - Each device marked in turn on both subchannels. Every word of 48 lines has an error on
       the marked device (zero in a third of the lines) and a nonzero error on one other
       device, and must come back with RUSER set. An error on the marked device alone is still
       corrected.
     - MC8
   * - ``mc9_update_limits``
     - tREFI 1,000 nCK and tRFC 120 nCK under a read stream. Sixteen PHY updates, each
       requested once three or more refreshes are owed (the test fails if none is), then
       twelve alerts each followed within eight cycles by a PHY update. The models check the
       refresh obligation, the back-off window and the update rules, and the test prints the
       most refreshes owed and the longest acknowledge time against the bound of the
       specification (380 cycles with PRAC on, so ``phyupd_resp`` is 400).
     - MC9
   * - ``mc10_scrub_rmw``
     - Scrub over 266,240 lines with an interval of one cycle. 300 partial writes, each
       followed by three reads of its line. Every merge completes and every read returns, and
       the longest read wait is printed against the bound.
     - MC10

Message model counterexamples
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each counterexample of the controller message model that no earlier test covers is a test of
its own.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Checks
   * - ``partial_read_waits_merge``
     - 64 rounds of a one-beat partial write of a settled line, behind row conflicts on its
       bank, then three reads of the line within three cycles. No read may return a half that
       the merge had not yet filled. The test fails if no read was taken before its line's WR.
   * - ``partial_read_merge_full_queue``
     - R stalled. 48 reads of other lines fill the return buffer and the host entries, a
       partial write of line A follows, and 40 reads of A by one ID queue behind it. The merge
       RD of A must reach DRAM while R is still stalled. Then the same without the other reads.
   * - ``forward_newest_entry``
     - R stalled behind 20 reads. Write 1 of A with its B, a read of A that waits for a
       return line, 44 writes that drain write 1, then write 2 of A and, after its B, a read of
       A. The last read must return write 2. The specification lets the controller hold write 2
       while the read of A waits, so R is released if write 2 gets no B within 600 cycles, and
       the test prints in how many rounds write 2 was taken with R stalled.
   * - ``same_id_line_reorder``
     - R stalled behind 20 reads. Read 1 of A by ID 1, write 1 of A, read 2 of A by ID 1, a
       drain, write 2 of A (with R released as above if it is held) and a second drain. Either
       version is accepted for each read. The test prints in how many rounds both writes
       reached DRAM while read 1 waited, and in how many read 1 returned the newer version.

Chipkill, poison and error logs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Checks
   * - ``chipkill_failed_device``
     - For each device, 64 settled lines get a random symbol in every word, in random words, a
       single bit in one word or 0xFF in every word, and are read twice in random shapes. Every
       word must be corrected. Then, for each device, a failed device on subchannel 0 and stuck
       bits on subchannel 1 under 240 random requests with partial writes.
   * - ``two_device_rate``
     - Eight rounds of nonzero errors on two random devices in every word of 128 lines. The
       share returned with RUSER clear is printed against the specification's 8/255 (3.14%),
       and no word may decode as clean.
   * - ``poison_roundtrip``
     - Lines written with 40% poisoned words and read back, then 64 partial writes over them,
       each read back after its B. A single-symbol error is then put on an unpoisoned word of
       each line and one scrub pass runs. Every line must be written back once, the write-back
       counts must match, the stored codewords must carry the poison pattern on exactly the
       poisoned words, and a read after the faults are removed must return the same poison.
   * - ``mark_mid_traffic``
     - A failed device on each subchannel under random traffic. Software marks it on each
       subchannel in mid-traffic and clears one again, with no ``mark`` interrupt. Then
       ``auto_mark`` with a threshold of 200: the failed device of each subchannel must be
       marked, its count must be at least 200, every other device count must stay zero, and
       ``IRQ_STATUS.mark`` and ``o_irq`` must be set.
   * - ``error_logs``
     - Directed reads one at a time: a corrected word, a detected word on two devices, a line
       of poisoned words and a second corrected word. Each log register and count is compared
       with the model, including the interrupt bits, the log being freed by its ``valid`` bit
       and the counts cleared by writes. With ``auto_mark`` and a threshold of 3, three reads
       with a corrected word on device 4 must mark it, and not before. Then mixed faults over
       80 lines read in random order on both subchannels, and every count compared again.

Each rate test allows four standard deviations of the binomial spread around the
specification's rate.

Scrub, refresh management and updates
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Checks
   * - ``scrub_patrol``
     - A 40-line range with an interval of 50 cycles, so a pass of both subchannels takes
       4,000 cycles, with light host traffic elsewhere. After three passes every line of both
       subchannels must have been read at least three times, with no gap between visits (or
       from the start) longer than a pass plus eight intervals, because host reads go first and
       may delay a start. ``SCRUB_LINE_COUNT`` must equal
       the scrub reads on DFI, ``SCRUB_WB_COUNT`` the reads of the six lines per subchannel
       that carry a fault, and ``IRQ_STATUS.scrub_pass`` must be set.
   * - ``rfm_hammer``
     - RAAIMT 16, RAAMMT 40 and a decrement of 16. Reads alternate between two rows of one
       bank and a pool on the other 31 banks, first with RFMsb and then with RFMab. The models
       fail any ACT at RAAMMT. ``RFM_COUNT`` must grow by the RFMs that the model saw, and the
       test prints the RFMs, the forced RFMs and the read rate of the other banks.
   * - ``backoff_drain``
     - PRAC on. Eight rounds of a 2:1 write and read mix in which an alert is forced once
       the drain has issued some writes. The model checks the back-off window, and
       ``BACKOFF_COUNT`` must grow by one for each alert.
   * - ``dfi_updates``
     - Controller updates every 3,000 cycles and a PHY update every 1,000 to 2,000 cycles, held
       20 to 200 cycles, under 8,000 random requests. The models check every update rule, count
       every PHY update requested, and at least one controller update per 5,000 cycles. The
       longest acknowledge time must stay within one cycle plus the grant bound G plus the
       interface drain of the specification, 261 cycles at the reset timing. That is above the
       reset ``phyupd_resp`` of 256, so the test programs 300.

Bank closing and DRAM reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each test takes the precharge point of an RDA or WRA from the ACT and column command that the
DFI monitor logged, with the timing the test programmed, and fails if its trigger did not come
while the point was still ahead.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Checks
   * - ``refresh_after_rda``
     - tREFI 1,000 nCK and tRFC 120 nCK. Two idle REFab per subchannel place the refresh
       ticks. Then 12,000 requests, two reads to one full-line write, over the 32 banks and 8
       rows of each subchannel. Queued writes keep rows open while reads wait, so refresh
       PREabs come with some rows open and others just closed by RDA. No PREab may come before
       the precharge point of an earlier RDA or WRA, and the test prints the first two early
       ones after RDA and after WRA on each subchannel. It also fails if no PREab follows a tick that fell between an
       RDA's ACT and its precharge point with 16 nCK to spare on each side, or if the model took
       another number of RDA than the monitor logged.
   * - ``sw_preab_after_rda``
     - tRAS 100 nCK and tRC 126 nCK, so that an APB access fits ahead of the precharge point.
       Eight reads of closed banks on both subchannels. Once the RDA is on DFI and counted by
       the model, a PREab is written to ``SW_CMD`` and must be loaded before the precharge
       point. The PREab must not come before that point, and ``SW_STATUS.busy`` and
       ``IRQ_STATUS.sw_done`` must follow it.
   * - ``phy_update_after_wra``
     - Eight writes of closed banks on both subchannels. Once the WRA is on DFI and counted by
       the model, the model requests a PHY update, which must be seen before the precharge
       point (the later of WRA + CWL + BL/2 + tWR and ACT + tRAS). ``dfi_phyupd_ack`` must not
       rise before that point.
   * - ``sw_command_dram_reset``
     - Bring-up to init mode, then ``DFI_CTRL`` = 0x2 and four cycles later an MRW of MR33 with
       0x5A on subchannel 0. No command may be driven on either subchannel while its
       ``o_dfi_reset_n`` is low, and ``SW_STATUS.busy`` must stay set over 60 register reads.
       After ``DFI_CTRL`` = 0x3 the MRW must be driven once, reach MR33 of the model and set
       ``IRQ_STATUS.sw_done``. The bring-up then ends with a write and a read on each port.

Reads and updates around merges and DRAM reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Checks
   * - ``forward_merge_behind_hits``
     - ``AGE_LIMIT`` from ``+age_limit`` and one to three partial writes from ``+partials`` (2
       by default). The list runs three at 512 and two at 1,024. Port 0 keeps up to 40 row-hit
       reads of row 333 of bank 9 queued, one RD every two cycles with R always ready, so the
       bank gets no PRE from tRTP. Partial writes to rows 200, 300 and 500 of bank 9 follow one
       at a time, then a read of ID 4 served from the last of them and a read of ID 4 to row
       400. Every read must finish within the bound computed from the registers as they read
       back. The test fails as not reached unless each partial write's line takes exactly one
       RD (its merge read) and at least eight reads are still pending when the forwarded read
       completes.
   * - ``phy_update_in_dram_reset``
     - Open-page mode. A read leaves bank 9 of subchannel 0 open, ``CTRL.normal`` is cleared and
       ``DFI_CTRL`` = 0x2 holds the DRAM in reset. The model then requests a PHY update, and
       ``dfi_phyupd_ack`` must come within 261 cycles of the request (Update grant, at the
       reset values) with ``o_dfi_reset_n`` still low. The test fails as not reached if the
       DFI log shows bank 9 closed before the request. The DRAM is then brought up again and
       each port writes and reads.
   * - ``reads_across_dram_reset``
     - Open-page mode. Lines 0 to 28 of row 50 of bank 9 on subchannel 0 are written with full
       lines, each with its own data. A read of line 0 leaves the row open, and reads of the
       other 28 lines are accepted. ``CTRL.normal`` is cleared, and once ``STATUS`` shows init
       mode, ``DFI_CTRL`` = 0x2. ``o_dfi_reset_n`` must fall within 100 cycles, and 40 cycles
       after it does ``DFI_CTRL`` = 0x3. Every read must complete within 4,000 cycles of the DRAM
       reset ending, with its data and with no DRAM rule broken, and an ACT of row 50 must follow
       the reset. The test fails as not reached if no read is pending when ``o_dfi_reset_n``
       falls. Note that the subchannel model drops the data of an RD still in flight when
       ``o_dfi_reset_n`` falls, so a burst given to the wrong read shows. With ``+hold_r`` (seed
       2 in the list) RREADY is held low from the first of the 28 ARs until the DRAM reset ends.
       The RDs then stop when the read data buffer is full, and the test waits 32 cycles with no
       RD before it leaves normal mode, so that no burst is in flight at the reset. It fails as
       not reached if every RD issued.

Merge reads behind forwarded reads
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests build chains of partial writes whose merge reads forwarded reads wait for, and check
every read against the bound computed from the registers as they read back. Each prints the
longest read wait against the bound, and the directed ones also print the wait of their read R.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Checks
   * - ``merge_order_bound``
     - ``AGE_LIMIT`` 16 at reset timing. Port 0 sends 48 one-beat partial writes (WSTRB
       0x0000FFFF) to 48 rows of bank 6 and waits for every B. It then sends 20 whole-line reads
       of further rows of that bank (IDs 0x40 to 0x53), read R of ID 0x10 of the last write's
       line and 47 reads of the other written lines in write order (IDs 0x80 to 0xAE), with R
       and B always ready. With ``+long_rows`` (seed 2) the timing has tRCD 40, tRP 60, tRAS 190
       and tRC 250 and the 20 reads are left out (a bound of 3,529 cycles). The test fails as
       not reached unless R's line takes no WR before R's AR, at reset timing none of the 48
       lines does, and no line whose entry was queued at R's AR takes a WR before the AR of its
       own read. A read whose line took no WR before its AR must leave the merge read as the
       line's only RD.
   * - ``merge_random``
     - ``AGE_LIMIT`` from ``+age_limit`` (16, 32 and 512 in the list, two seeds each), and
       with ``+long_rows`` tRCD 40, tRP 60, tRAS 190 and tRC 250 (at 16 and 32). Both ports run
       16 rounds at once with R and B always ready, no software command and no error burst.
       Each round settles 36 to 47 lines in distinct rows of one to three banks, most of them
       in one bank, and 12 to 28 lines in other rows of those banks. Each line then gets a
       partial write of one or two beats (INCR, unaligned INCR or WRAP) whose strobes never
       cover the line, with reads and merging partial writes mixed in, and one to three reads
       after its B. Most IDs are 0 to 7. The later reads go in random order, readers of young
       entries first or readers of old entries first, with the other-row reads mixed in or
       first. A round fails as not reached unless a read is taken after its line's B and before
       that line's merge RD on DFI.
   * - ``merge_break_chain``
     - ``AGE_LIMIT`` 16 (4,095 with ``+age_limit``, seed 2). Eight row conflicts in bank 22 and a
       partial write there whose merge read holds the kept entry, then 47 one-beat partial
       writes to rows 100 to 146 of bank 9. Eight row conflicts in bank 9, reads of the eight
       youngest entries, R (WRAP from beat 1) of the 39th, then reads of the 38 older entries in
       random order. The test fails as not reached unless the eight reads and R each take
       exactly one RD of their line after its B and after their AR, and the merge read in bank
       22 comes after the first of them.
   * - ``merge_break_second_reader``
     - As ``merge_break_chain`` with twelve row conflicts in bank 9. R (one beat) reads the
       youngest entry, and R's line is read again after every eighth read of the older entries.
       A full-line write of R's line is offered behind the first of them, and a read after its
       B must return it. The test fails as not reached if R completes before the second read of
       its line.
   * - ``merge_break_same_id``
     - Six row conflicts in bank 9, then a chain of one ID: a row conflict and 18 reads of the
       youngest entries, each waiting for the one before. Reads of other IDs to the 29 older
       entries follow. R is the last read of the chain.
   * - ``merge_break_drain``
     - As ``merge_break_second_reader`` without the second reads, with 64 more partial writes
       to bank 9 waiting at AW, so the write queue stays full. ``DRAIN`` at reset values, and
       high 16 and low 8 for seed 2. The test fails as not reached unless some of those writes
       still wait at R's AR.
   * - ``merge_break_both_ports``
     - tRCD 40, tRP 60, tRAS 190 and tRC 250 (a bound of 3,529 cycles). On both ports at once:
       20 row conflicts and the held merge read in bank 22, 47 partial writes to bank 9, R of the
       youngest entry and reads of the 46 older ones.
   * - ``merge_break_refresh``
     - tRCD 40, tRP 60, tRAS 190, tRC 250, tREFI 1,560 nCK and tRFC 256 nCK (a bound of 4,546
       cycles). Row hits in bank 22 until 6 x tREFI keep refreshes postponed. Then 39 partial
       writes to bank 9, 29 row conflicts in bank 9, R of the 39th entry and reads of the 24
       oldest. The test fails as not reached unless at least three refreshes are owed at R's
       AR.
   * - ``merge_gap_banks``
     - ``AGE_LIMIT`` 16 on port 0. Four row-conflict reads of bank 22 go ahead of a one-beat
       partial write there, whose merge read holds the kept entry while 28 one-beat partial
       writes to rows of banks 5, 18, 11 and 28 in turn (``+banks=2`` uses two) get their B,
       and 27 reads of them in write order and then read R of the last are sent. At each merge
       read's ACT a read of a new row of the next entry's bank is sent so that its ACT would
       come in the cycle after the merge RD. The test prints the mean and widest distance
       between merge RDs, and how many had a younger read of their bank pending in between and
       how many had its ACT there. ``+long_rows`` sets tRCD
       40, tRP 60, tRAS 190 and tRC 250. ``+warm=<n>`` first keeps row-conflict reads waiting
       for n cycles from normal mode, so refreshes reach the postponement limit during the
       wait. ``+burst=<n>`` sends n reads of four queued full-line writes at the ACT of R's
       merge read, and ``+stream=<n>`` keeps up to n of them outstanding for the whole chain.
       The test fails as not reached unless each read of an entry takes exactly one RD of its
       line, the first merge RD in bank 22 comes after the first reader's AR and, without
       ``+stream`` or ``+burst``, a younger read is pending in some gap.
   * - ``merge_gap_tail``
     - As ``merge_gap_banks`` without the younger reads, with 30 partial writes in bank 5
       (``+banks=4`` spreads them), six row conflicts ahead of the first partial write and 29
       readers ahead of R. At the ACT of the merge read before R's (R's own with
       ``+burst_back=0``), 30 reads of four queued full-line writes are sent, so the copy path
       is full when R's data lands. The test prints the cycles and copies from R's merge RD to
       its last beat, and fails as not reached unless a copy completes in that time.

Performance
~~~~~~~~~~~

Each test prints a ``FIGURE`` line and fails when it misses its target.

.. list-table::
   :header-rows: 1
   :widths: 26 54 20

   * - Test
     - Measures
     - Target
   * - ``idle_read_latency``
     - Sixteen idle reads of banks closed by PREab, refresh off: cycles from the AR handshake
       to the ACT on DFI, and from the last valid read data phase to the first R beat. The
       worst of each is printed.
     - at most 3 cycles each
   * - ``stream_read_busy``
     - 4,000 reads over the 128 columns of one row, AR always offered, RREADY high, default
       refresh. R busy from the 400th R beat until the last AR is taken.
     - at least 85%
   * - ``random_read_busy``
     - 5,000 random reads over 1,024 lines spread over the 32 banks and 32 rows of subchannel
       0, measured as above.
     - at least 70%
   * - ``mixed_bus_busy``
     - Random full-line reads and writes at 2:1 on both ports over 1,024 lines each. Data bus
       phases (write or read enable) over all phases, per subchannel.
     - at least 60%
   * - ``drain_read_wait``
     - Alternating write-heavy and mixed phases on both ports, RREADY high. Longest read wait
       from AR handshake to last R beat, with every read checked against the bound.
     - the specification's bound

The bound on a read's wait is the specification's (Performance, "Bound on a read's wait"),
2,200 cycles with the reset values. The testbench computes it in one place from the timing
fields, ``AGE_LIMIT`` and the refresh count of the specification, and fails a test that
switches it on at a ``t_refi`` below the specification's condition. These tests send no error
bursts and no software commands while they measure, so the specification's term for error
bursts is zero. The watchdog checks each read against the bound until its first R beat, and
the test's figure checks it to the last beat when the test ends.

Random traffic
~~~~~~~~~~~~~~

``random_mixed`` sends 8,000 requests over 160 lines per port: 3% rejected, the rest random
shapes, 40% writes with random strobes and poison, IDs from 0 to 31, valid gaps on some
channels, W ahead of AW on port 1, and R and B backpressure that changes every 2,000
requests. Every pool line is read back at the end.

Seeds
-----

Each test runs on seed 1. ``same_id_order``, ``reset_in_traffic``, ``chipkill_failed_device``,
``mc8_marked_plus_one``, ``two_device_rate``, ``mc6_poison_rate``, ``mc1_scrub_write_race``,
``dfi_updates`` and ``mark_mid_traffic`` also run on seed 2, and ``random_mixed`` on seeds 1 to
3. The seed picks the channel strap, the lines and the data.

System test
-----------

The system testbench (``cml_sys_tb``) puts the slice's layout build (256 KiB, 16 ways) in front
of one controller with two subchannel models, so that fills, write-backs and bank clears run
through both blocks. Its file list ``dv/sys/sys_tb.f`` names every file of the two RTL lists
once and finds controller units that it does not name in ``rtl/`` by module name, so a new
controller unit needs no change to it. A test is chosen with ``+test=<name>`` and a seed with
``+seed=<n>``.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Component
     - Job
   * - Slice models
     - The slice testbench's AXI master, APB master, peer hint generator, victim checker and
       reference model, unchanged.
   * - Split
     - Sends each AR and AW of the slice master port to controller port 0 or 1 by bank-ID bit
       5 of its address, with the 5-bit ID zero-extended to 9 bits. W beats go to the port of
       their AW, in AW order. R and B of the two ports are merged with a random pick per beat,
       and a beat offered and not taken keeps its port. The slice accepts interleaved beats of
       different ARIDs, so some seeds interleave fills and others keep the two beats of a fill
       together.
   * - Controller
     - ``cml_mc`` with its channel strap and its own APB master.
   * - Subchannel models
     - Two copies of ``cml_mc_ddr5_model`` with the refresh check on from normal mode.
   * - Master-port monitor
     - Records fills and write-backs for the slice checker and applies the memory model's rules
       to the slice master port.

Address map and bring-up
~~~~~~~~~~~~~~~~~~~~~~~~

We write the same eight hash masks into both blocks before any traffic. Bank-ID bit 5 has its
base bit at PA[14], bits 0 to 4 at PA[15] to PA[19] and bits 6 and 7 at PA[20] and PA[21]. Mask
*b* also selects PA[25 + *b*] and PA[33 + (*b* mod 4)]. With these masks the lines of one set
spread over both subchannels and many banks, and the map is one-to-one for the controller. The
controller strap is the seed modulo 4. The address generator flips PA[20] and PA[21] where
needed, so every test line is in the strapped channel and has PA[45:37] zero. Only the slice's
clear input for that channel is driven, by ``o_clear_valid`` and ``o_clear_bank``. The other
three stay low.

Both blocks leave one reset together. The controller goes through the bring-up of its own
tests, with the system masks written in init mode and ``MAP_STATUS`` polled until the check
ends with the map good. The slice waits for its initialization and then takes the masks.

The reference model starts a line from the slice testbench's seed image. When a line is first
used, the testbench writes that image into its subchannel model as codewords built by its own
encoder from the specification's chipkill code, before any request for the line can reach the
controller.

Checks
~~~~~~

- Every read and write at the slice slave port is checked by the reference model.
- The victim checker predicts every victim and write-back from the tag, RRPV and tracker state,
  with the controller's clears as tracker input. Every write-back matches an outgoing hint of
  its bank, and no hint is left over at the end.
- The slice master port follows the slice's rules: fill and write-back shapes, ARID and AWID
  reuse, no fill of a line while its write-back waits for B, stable payloads and no X.
- Every request at controller port *p* has bank-ID bit 5 equal to *p* and the strap in bits
  [7:6]. R and B come back with no ID bit above bit 4, no error response and no poisoned word,
  because no fault is injected.
- Every clear names a bank that took a write at the controller. At the end every bank that
  took a write has a clear after its last write, within 100,000 cycles.
- After the final read-back and a clean-all, every test line in the subchannel models decodes
  as clean codewords holding the newest data.
- The subchannel models count no rule violation. The watchdog fails a test after 20,000 cycles
  without a slave-port handshake while requests are pending, or past 3,000,000 cycles.

The slice memory model is replaced by the controller, so its latency, reordering and error
knobs, its write-queue model with the bank-spread figure, and the completion bound that depends
on its latency are not part of this test. Backpressure on the memory side comes from the
controller itself and from random gaps on the split's R and B.

Tests
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Traffic
   * - ``smoke``
     - 200 requests over 40 lines in two sets, half writes, four outstanding.
   * - ``random_mix``
     - 2,000 requests over 96 lines in four sets and a few far lines: 45% writes with random
       strobes, 3% unsupported shapes, 4 to 32 outstanding, peer hints, and the bank-aware
       search switched on and off during traffic.
   * - ``random_backpressure``
     - As ``random_mix`` with 1,200 requests, heavy R and B backpressure at the slave port, R
       and B stalls, split gaps up to 40% and PHY read spread up to 40%.

Each test ends with every line read back, a clean-all and the DRAM comparison.

Results
~~~~~~~

The Verilator build of the system testbench takes about 330 s with one job. Every run below
passed. Cycles are controller cycles from reset to the end of the DRAM comparison.

.. list-table::
   :header-rows: 1

   * - Test
     - Seed
     - Strap
     - Fills
     - Write-backs
     - Clears
     - Victims checked
     - Cycles
     - Run time
   * - ``smoke``
     - 1
     - 1
     - 78
     - 58
     - 58
     - 90
     - 26,000
     - 7.1 s
   * - ``random_mix``
     - 1
     - 1
     - 734
     - 496
     - 486
     - 821
     - 32,800
     - 10.8 s
   * - ``random_mix``
     - 2
     - 2
     - 701
     - 534
     - 523
     - 799
     - 32,000
     - 11.1 s
   * - ``random_backpressure``
     - 3
     - 3
     - 483
     - 339
     - 336
     - 538
     - 32,400
     - 9.0 s
   * - ``random_backpressure``
     - 4
     - 0
     - 468
     - 322
     - 315
     - 521
     - 32,000
     - 10.6 s

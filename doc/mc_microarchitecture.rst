DDR5 memory controller microarchitecture
========================================

The controller serves one DDR5 channel of two subchannels. Each subchannel has its own AXI4
slave port, host unit, read queue, write queue, scheduler and DFI unit, so the two halves share
only the registers, the configuration and the bank clear output. Types and field widths are in
``cml_mc_pkg``.

.. code-block:: text

     AXI4 s0                 AXI4 s1                     APB
        |                       |                         |
   +----v------+           +----v------+            +-----v-----+
   |cml_mc_host|           |cml_mc_host|            |cml_mc_csr |--> o_irq
   +-+------+--+           +-+------+--+            +--+--------+
     |      |                |      |     config, software commands
   +-v--+ +-v--+           +-v--+ +-v--+
   |rdq | |wrq |--clears   |rdq | |wrq |--clears --> cml_mc_clear_merge --> o_clear
   +-+--+ +-+--+           +-+--+ +-+--+
   +-v------v--+           +-v------v--+      cml_mc_scrub: patrol and
   |cml_mc_    |           |cml_mc_    |      demand reads into both rdq,
   |sched      |           |sched      |      write-backs into both wrq
   +-----+-----+           +-----+-----+
   +-----v-----+           +-----v-----+
   |cml_mc_dfi |           |cml_mc_dfi |
   | ecc enc,  |           | ecc enc,  |
   | ecc dec   |           | ecc dec   |
   +-----+-----+           +-----+-----+
       DFI 0                   DFI 1

Unit boundaries
---------------

Every signal below is per subchannel unless it says otherwise. "Cycle n" is the controller
cycle in which a signal is valid. Valid-ready pairs transfer in a cycle in which both are high.

Host to read queue and write queue
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- ``o_rd_push`` with ``o_rd_req`` writes one read into the read queue at the end of the cycle.
  The host pushes only while ``i_host_space`` is high, so a push is never refused. Error reads
  (DECERR, SLVERR) are pushed too, with ``resp`` set, so that they keep their place in the
  order of their ID. They never reach DRAM.
- The same push is the write queue look-up of ``o_rd_req.addr``. ``i_lookup_hit`` and
  ``i_lookup_entry`` answer combinationally in that cycle, and the host copies them onto
  ``o_rd_fwd`` and ``o_rd_fwd_entry``. On a hit the write queue counts one more read that will
  copy the entry. Error reads do not look up (the host drives ``o_rd_fwd`` low for them, and
  the write queue ignores a look-up whose request carries an error response).
- ``o_wr_valid`` with ``o_wr_req`` offers one whole write (one or two beats gathered, strobes
  per byte of the line, poison per word). ``i_wr_ready`` accepts it, and the host returns B
  once it is accepted. A write with no strobe set in a word leaves that word as it was.

Read queue and write queue to the scheduler
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- The scheduler drives, from registers: ``o_open_valid`` and ``o_open_row`` per bank, and the
  per-bank ready flags ``o_can_act``, ``o_can_pre``, ``o_can_rd`` and ``o_can_wr``. A flag high
  in cycle n means the command to that bank can be placed in some phase of the command that
  the scheduler registers at the end of cycle n, with every timing rule met. ``o_write_mode``
  is the current mode and ``o_slot_free`` says a return buffer line is free.
- The read queue computes its pick combinationally in the same cycle, and the write queue
  registers its pick, so a write pick made in cycle n is offered in cycle n+1 (and withdrawn
  if the entry is no longer complete then). A pick is the entry a queue wants issued next and
  the command it needs (``NEED_CAS`` for a row hit, ``NEED_ACT`` for a closed bank,
  ``NEED_PRE`` for a bank open on another row). Only entries whose command has its ready flag
  high are picked. Row hits go first, then the oldest by an age matrix, but an entry at the age
  limit goes before row hits, and no younger entry gets a CAS to its bank until it has been
  served. The read queue picks only read-modify-write reads while ``i_write_mode`` is high,
  a scrub read only in read mode when no other read can be picked, and a host read that needs
  a return line only while ``i_slot_free`` is high. A forwarded or error read (``no_dram``) is picked as ``NEED_CAS``
  with no bank check, once its write queue entry has ``o_data_ready`` set (forwarded reads)
  and its ID order allows.
- ``o_hit_pending`` has one bit per bank: some entry of the queue hits the bank's open row.
  ``last_hit`` in the pick says no other entry of that queue hits it. The scheduler closes the
  row with RDA or WRA when both queues have no other hit.
- The scheduler answers with ``o_rdq_issue`` or ``o_wrq_issue`` in the same cycle (combinational
  from the offered picks), and registers the command at the end of that cycle. The queue updates the
  entry at the end of the cycle: a CAS frees a read queue entry and marks a write queue entry
  issued. ``o_issue_slot`` is the return line that a host read issued in this cycle takes.
- ``o_bank_event`` reports the ACT and PRE (one bank or all) issued in this cycle, so the
  queues update their row-hit flags at the end of the cycle. An RDA or WRA is reported as a PRE
  of its bank in the same cycle. A read pushed in the same cycle must take the event into
  account.

Read return
~~~~~~~~~~~

- The return buffer holds ``RET_LINES`` lines per subchannel and is used as a ring. The
  scheduler hands out lines in issue order (``o_issue_slot``), and the host frees them in the
  same order, one pulse of ``o_ret_free`` per line, after the last R beat of its burst. A read
  that needs no DRAM still takes a line, so that R keeps issue order.
- When a host read issues (CAS or ``no_dram``), the read queue reports it to the host in the
  same cycle on ``o_ret_alloc`` (line, ID, beat order, response, ``no_data``). A forwarded read
  also sends ``o_copy_valid`` with its write queue entry and line. The write queue copies the
  two beats into the line through ``o_copy`` when ``i_copy_ready`` allows, then counts the
  copy done, so the entry is not reused before every counted read has copied it.
- ``o_rd_beat`` from the DFI unit carries decoded read data, one AXI beat a cycle, with its
  tag: ``RD_HOST`` with the return line, ``RD_RMW`` with the write queue entry, ``RD_SCRUB``.
  A DRAM read delivers beat 0 (words 0 to 3) first and beat 1 later, in the next cycle when
  the PHY returns the burst's phases without a gap. Each beat carries its ``beat`` field. Read
  data can never be held, so the host and the write queue take it in the cycle it arrives.

Write data
~~~~~~~~~~

- A WR or WRA issued in cycle n (``o_wrq_issue`` high in cycle n) gets its data from the write
  queue on ``o_wr_beat``: beat 0 in cycle n+2 and beat 1 in cycle n+3, exactly. The write queue
  gives these reads of its data buffer priority over every other use.
- The DFI unit receives the command at the end of cycle n (``i_cmd`` valid in cycle n+1),
  encodes the beats and drives them on the write data phases ``t_phy_wrlat`` DRAM clocks after
  the command's first clock. The smallest ``t_phy_wrlat`` that this allows is 16.
- The write queue counts pending writes per bank. The WR or WRA that leaves no pending write
  for its bank raises ``o_clear_valid`` with the bank in the next cycle.

Commands and DFI
~~~~~~~~~~~~~~~~

- ``o_cmd`` is registered in the scheduler: one command a cycle, with the phase of its first
  CA clock. A two-clock command in phase 3 also holds phase 0 of the next cycle, so the
  scheduler never places a command there, and the DFI unit drives the second clock there.
- Read tags travel with RD, RDA and MRR commands. The DFI unit queues them in command order,
  with the read's DRAM address, and attaches each to the data it captures.
- The scheduler takes ``dfi_reset_n`` of ``DFI_CTRL`` from the register unit and DFI init
  complete from its DFI unit, and it chooses no command in a cycle in which ``dfi_reset_n`` is
  low. The DFI unit drives ``o_dfi_reset_n`` one cycle after the register, and later while reads
  on the DFI wait for data, so every command reaches the DFI with ``o_dfi_reset_n`` high.

Update windows and alerts
~~~~~~~~~~~~~~~~~~~~~~~~~

- ``o_upd_req`` from the DFI unit asks its scheduler for a quiet window, for a PHY update or
  a controller update. ``o_upd_grant`` is registered in the scheduler. While it is high every
  bank is closed, with any auto-precharge past its precharge point, and no command issues. The
  scheduler raises it once the refreshes and back-off RFMs owed before a window have issued
  (design-review row MC9), keeps it while the request stays high, and drops it in the cycle
  after the request falls.
- ``o_refresh_gap`` from the scheduler is high while the tRFC or tRFMab of an all-bank
  command runs. A controller update starts only in such a gap.
- ``o_alert`` from the DFI unit is any phase of ``dfi_alert_n`` low, registered once. The
  scheduler reads it only with ``prac_enable`` set.
- ``o_rfm_event``, ``o_rfm_forced_event`` and ``o_backoff_event`` are one-cycle pulses to the
  register unit.

ECC events
~~~~~~~~~~

- ``o_ecc_event`` from the DFI unit comes in the cycle of the read beat it describes. It is
  valid when some word of the beat is not clean, and carries the read's kind and DRAM address,
  the beat, and per word the status (clean, corrected, detected, poison), the corrected device
  and the syndrome. MRR reads make no event. The register unit takes both subchannels' events
  in one cycle, and the scrub unit takes those of scrub reads and of host reads.

Scrub
~~~~~

- ``cml_mc_scrub`` serves both subchannels. It offers one read a subchannel at a time on the
  read queue's kept scrub entry (``o_scrub_valid``, ``o_scrub_addr``, ``i_scrub_ready``). The
  read queue keeps ``o_scrub_ready`` low in a cycle with a host push, so the top drives the
  write queue look-up with the scrub address in that cycle, with ``i_lookup_count`` low so
  that a hit counts no reader. The hit comes back to the scrub unit and cancels the line's
  write-back.
- The top copies every host write that the write queue takes (``wr_valid`` and ``wr_ready``
  with the line address) to the scrub unit, which cancels a write-back of that line from the
  push cycle on.
- A write-back is a whole line on ``o_wb_valid`` and ``o_wb_req`` into the write queue's
  ``i_wb_valid`` port. The write queue takes it only in a cycle with no host write offered,
  into a new entry, never merged.
- ``o_scrub_line``, ``o_scrub_pass``, ``o_scrub_writeback``, ``o_scrub_cancel`` and
  ``o_scrub_drop`` are one-cycle pulses to the register unit.

Host unit
---------

``cml_mc_host`` is one AXI4 slave per subchannel, with the subchannel number as its parameter
``SUBCH_ID``. It maps and checks every request, gathers write data into whole lines, keeps B in
AW order and returns read data from a return buffer of ``RET_LINES`` lines in issue order.
AWREADY and ARREADY are low in reset and in init mode. WREADY is low there too, except for the
remaining beats of a write whose AW was already taken.

Address map and checks
~~~~~~~~~~~~~~~~~~~~~~

AR and AW each have their own copy of the map, a function evaluated in the handshake cycle.
Bank-ID bit b is the XOR tree of PA[39:6] under ``cfg.map_mask[b]``, and each of the 23 column
and row bits is a 31-to-1 multiplexer over PA[36:6] selected by ``cfg.map_pick[j]``. The picks
come precomputed from the register unit, so the host knows nothing about base bits. The checks
run in parallel and the first failing one decides the response: PA[45:37] set gives SLVERR,
another channel or subchannel gives DECERR and an unsupported shape gives SLVERR.

Reads
~~~~~

The mapped AR is registered once and is always pushed into the read queue in the next cycle,
so a read's age in the queue starts one cycle after its AR handshake. The write queue answers
the look-up in the push cycle, and ``o_rd_fwd`` is that answer for an OKAY read and low for an
error read.

ARREADY is high only when the read it would take is sure to find a free host entry in the next
cycle. With the register empty that needs one free host entry (``i_host_space``). With the
register full, its read is pushed in this cycle and takes one entry, so ARREADY needs two
(``i_host_space2``). The read queue derives both flags from its valid bits alone, and ARREADY
does not depend on ARVALID. Reads are taken one a cycle while at least two host entries are
free.

Writes
~~~~~~

Mapped AWs wait in a four-entry queue. W beats go into one of two gather slots, each holding
the beats of one write in burst order with their strobes and WUSER bits. A slot is filled while
the other waits for the write queue, so a line is taken every two cycles. The line request is
built from the slot at the head and the AW at the head of the queue. Burst beat k goes to line
half k XOR PA[5], and a half without a beat has no strobes. A poison bit is kept only for a word
that has at least one strobe, because the write queue leaves a word without strobes untouched.

A W beat that comes before its AW is stored in the slot as usual. If the AW then turns out to be
an error write, the slot is emptied and the remaining beats are dropped as they come until
WLAST. An error write still passes the head of the AW queue in order, so its B keeps its place
behind earlier OKAY writes. B entries go into a four-entry queue when the write queue accepts a
line, or when an error write has seen WLAST. With the B queue full, no line is offered.

Read return buffer
~~~~~~~~~~~~~~~~~~

Line data sits in two single-port RAMs of 16 x 260 bits (256 data bits and four poison bits),
one per line half, behind ``cml_sram_1p``. A whole line of 16 x 520 bits would pass the flow's
4,096-bit limit for flops. Headers (ID, beat order, response, length, ``no_data``) and one
present bit per half are flops.

Each RAM serves one access a cycle in this priority:

1. The write of a decoded DRAM beat (``i_rd_beat``), which can never be held.
2. The R read of the next beat of the line at the issue pointer.
3. A copy from the write queue. ``o_copy_ready`` is low when the half of ``i_copy`` is taken
   by either of the first two.

The issue pointer walks the ring in allocation order and sends each beat of its line into a
two-entry R queue that drives the R outputs from flops. A beat enters the queue in one of four
ways:

- one cycle after its RAM read,
- in the same cycle as zeros for an error line,
- in the same cycle from the recent-beat flops, which hold the last DRAM beat written to each
  half with its line number,
- in the same cycle straight from ``i_rd_beat`` when the beat due is the one arriving. This
  bypass gives the idle figure below.

A same-cycle beat waits while a RAM read is landing, so the queue takes one beat a cycle. A beat
is issued only when the queue will have room, counting the beat that R takes in the same cycle.

The recent-beat flops are there for WRAP lines from beat 1. Such a line sends beat 0 after beat
1, in the cycle in which the next line's beat 0 is written to the same RAM, so a RAM read would
have to wait and R would fall behind the decoder by a cycle at every change between INCR and
WRAP. A recent-beat entry is dropped when its line is allocated again. Behind backpressure, R
reads the RAM, and a read that collides with a DRAM write waits one cycle and then runs in the
other phase.

A line is freed once R has sent its last beat and both of its halves have been written. DRAM
returns both beats and the write queue copies both beats even for a one-beat burst, and the
second half must not land in the line after the scheduler has handed it out again. The free is
a registered pulse of ``o_ret_free``, one cycle after the last R handshake when the line is
complete by then, and lines are freed in ring order. Because of this wait the ring can be full
with the issue pointer back on a line that R has finished, so the issue side keeps its own count
of allocated lines not yet sent and does not look at the line's valid bit.

Storage
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Store
     - Size
     - Kind
   * - Return line data and poison
     - 2 x 16 x 260 bits
     - RAM
   * - Return line headers, valid and present bits
     - 16 x 25 bits
     - flops
   * - Write gather slots
     - 2 x 2 x 292 bits
     - flops
   * - Recent DRAM beats
     - 2 x 264 bits
     - flops
   * - R queue
     - 2 x 272 bits
     - flops
   * - AW queue and B queue
     - 4 x 41 and 4 x 11 bits
     - flops

Assertions
~~~~~~~~~~

The host asserts AXI stability on all five channels (a valid stays high with its payload
unchanged until its handshake) and on the line request to the write queue. On the return ring
it asserts that allocations come in ring order into free lines only, that DRAM beats and copies
go to live lines that carry data, that each half of a line is written once per allocation, that
a RAM read or a beat from the recent-beat flops is only issued for a half that has been written,
that the R queue never overflows, and that R is valid only while its line is live.

Unit test
~~~~~~~~~

``cml_mc_host_tb`` drives AR, AW and W with random supported and unsupported shapes, addresses
in other channels and subchannels and with PA[45:37] set, and W beats well ahead of their AW.
Its own copy of the map, written from the map rule, gives the expected bank, row and column, and
the expected response follows the check order. A model of the queues answers with random push
space, look-up hits and write queue acceptance. It issues pushed reads in a random order within
16 return lines, returns DRAM beats in issue order at a random latency with beats of other read
kinds mixed in, and copies forwarded lines beat by beat in a random order. Every R beat is
checked for ID, response, data, RUSER and RLAST, every B for its ID, response and AW order, and
every line request for its address, data, strobes and poison. Phases with random masks, heavy
backpressure, W ahead of AW, init mode and two resets in traffic each end with a drain in which
every return line must be freed once.

The figures below come from directed tests in the same testbench. The R figures assume DRAM
beats back to back with no R backpressure.

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
   * - AR handshake to read queue push, idle
     - 1 cycle
   * - DRAM beat to the first R beat of a head line, INCR and WRAP from beat 1
     - 1 cycle for both
   * - R busy, streaming INCR reads
     - 100.0%, 400 lines
   * - R busy, streaming reads, half WRAP from beat 1
     - 99.9%, 400 lines
   * - Whole-line writes, 200 lines with no backpressure
     - 402 cycles, one line every two cycles

Read queue
----------

``cml_mc_rdq`` holds ``RDQ_ENTRIES`` (32) reads per subchannel, all in flops. Entries 0 to 29
take host reads. Entry 30 is kept for the read-modify-write read of the write queue and entry
31 for the scrub read. Host reads cannot hold out a merge, and neither can scrub (design-review
row MC10). A host read takes the lowest free host entry. ``o_host_space``, ``o_host_space2`` and
``o_rmw_ready`` come from the registered valid bits. ``o_scrub_ready`` also stays low in a cycle with a host
push, because the top then uses the write queue look-up for the host read. An entry freed in a
cycle takes a new read from the next cycle on.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Held by
     - Use
   * - valid
     - 1
     - every entry
     -
   * - bank, row, column
     - 28
     - every entry
     - pick address, bank compares
   * - age
     - 12
     - every entry
     - cycles since the push, saturating at 4095
   * - row hit
     - 1
     - every entry
     - the bank is open on the entry's row
   * - ID, beat order, response, length
     - 21
     - host entries
     - copied to ``o_ret_alloc``
   * - forwarded, write queue entry
     - 7
     - host entries
     - forwarded reads (entry 30 keeps its write queue entry)
   * - tail
     - 1
     - host entries
     - youngest queued read of its ID
   * - dependency valid, target
     - 6
     - host entries
     - the older read of the same ID that must issue first
   * - behind a forwarded read
     - 1
     - host entries, entry 31
     - younger than a forwarded read at or past the limit, so behind entry 30

Age order and same-ID order
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The age order is a triangle of 496 flops, one per pair of entries i < j, set when i is older
than j. A push makes the new entry younger than every other. Reads pushed in the same cycle are
ordered oldest first as host read, read-modify-write read, scrub read.

A host read whose ID matches the tail of a queued read takes a dependency on that entry, and the
tail moves to the new read. The dependency is cleared when its target is freed, which happens
only when the target issues its CAS or its no-DRAM pick. A dependency therefore cannot point at
an entry that has been used again. A tail that issues in the push cycle is not matched.
Forwarded and error reads take part like any other host read. Each read waits for the one
before it of its ID. A chain therefore issues in push order, and R keeps per-ID order because
the return buffer is filled in issue order.

Row-hit flags
~~~~~~~~~~~~~

At push, the flag comes from ``i_open_valid`` and ``i_open_row`` with the bank event of the same
cycle applied over them. After that, an ACT of the entry's bank sets the flag when its row
matches, and a PRE of the bank or a PRE all clears it. The flag of a read that needs no DRAM is
ignored everywhere.

Pick
~~~~

An entry is eligible when every condition below holds:

- Its next command has its ready flag high: ``i_can_cas`` for a row hit, ``i_can_act`` for a
  closed bank and ``i_can_pre`` for a bank open on another row.
- A forwarded or error read needs no flag and is picked as ``NEED_CAS`` with ``no_dram`` set.
  A forwarded read also waits for ``i_wrq_data_ready`` of its write queue entry.
- A host read needs ``i_write_mode`` low, ``i_slot_free`` high and no dependency.
- A row hit that needs DRAM has no older entry of the same bank that needs DRAM, is at or past
  the age limit and waits for no older read of its ID.
- The scrub read needs ``i_write_mode`` low. It needs no return line, because its data goes to
  the scrub unit.
- While a forwarded read at or past the limit waits, a host read younger than it that needs
  DRAM, and the scrub read, are not in the bank of the next merge read (``i_rmw_next_bank``
  with ``i_rmw_next_valid`` high).

An entry's age is 0 in the first cycle after its push and saturates at 4095. The entry is at or
past the limit when its age is at least ``cfg.age_limit``. That state is registered, and a new
``cfg.age_limit`` takes effect one cycle after it is written. Among the eligible entries, those at
or past the limit go first, then row hits and reads that need no DRAM, then the rest. The oldest
entry of the first class that is not empty is picked. The scrub read comes after all of them, so
it is picked only when no other entry is eligible. It never counts as at or past the limit,
because that would end drains and hold back row hits on its behalf.

An entry that waits for an older read of its ID holds back no row hit, even at or past the
limit. The read it waits for can be a forwarded read whose write queue entry waits for its merge
read, and that merge read can be a row hit in the same bank. If the waiting entry held the bank,
the three would wait on each other, while a younger read of a third row past the limit kept
closing the merge read's row. The entry starts to hold its bank in the cycle after the read it
waits for issues. That read is older, so it is served first in any case, and the bound on a
read's wait keeps its terms.

While a forwarded read at or past the limit waits, entry 30 also counts as at or past the limit.
It is placed in the age order just behind the oldest such forwarded read, ahead of every younger
entry, and holds its bank against them. A merge read that a forwarded read waits for is
usually pushed after that read. Without this rule it would lose to every row hit of its bank
until its own limit, and younger reads past the limit would go ahead of it. Both the flag and the
"behind a forwarded read" bit of each host entry and of the scrub entry are registered from the
next state, so the precedence and the same-bank holds still come from registers only.

Entry 30 is empty between two merge reads, from the cycle after one issues its CAS until the
next is pushed, and for longer when the write queue holds its next request back for line-write
space. A younger read that opened another row of the next merge read's bank in that gap would
make the next merge read wait for PRE at that ACT plus tRAS and for its own ACT at plus tRC,
nearly a whole row cycle more for each merge read of a chain (design-review row MC38). We
therefore take the bank of the next merge read from the write queue, registered, on
``i_rmw_next_valid`` and ``i_rmw_next_bank``, and while a forwarded read at or past the limit
waits, the host reads behind it and the scrub read give that bank no ACT, PRE or CAS. Reads
older than the forwarded read and entry 30 itself are not held. The hold is a 5-bit compare of
registers per entry and meets the ready flags only at the AND that forms the eligible bit.

We keep the path from the ready flags to ``o_pick`` shallow. The class of each entry and the
age triangle come from registers, and the precedence between every two entries is settled
before the flags arrive. The pick is then the eligible vector ANDed with each entry's row of that
precedence matrix, a 32-input OR per entry, and one-hot AND-OR selects for the fields. The
scrub read's lowest place is a constant row and column of that matrix, so it adds no logic to
the other picks. The same-bank compares behind the age-limit hold and ``last_hit`` also use
registers only.

Issue and read return
~~~~~~~~~~~~~~~~~~~~~

ACT and PRE leave the entry queued. ``NEED_CAS`` frees it at the end of the cycle. For a host
read, ``o_ret_alloc_valid`` is raised in the issue cycle with line ``i_issue_slot`` and the
entry's ID, beat order, response and length, with ``no_data`` set for an error read. A
forwarded read also raises ``o_copy_valid`` with its write queue entry and the same line. These
fields are read through the pick select. The scheduler must therefore issue the pick unchanged.

.. list-table::
   :header-rows: 1

   * - Output
     - High when
   * - ``o_host_space``
     - some host entry is free
   * - ``o_host_space2``
     - at least two host entries are free
   * - ``o_rmw_ready``
     - entry 30 is free
   * - ``o_scrub_ready``
     - entry 31 is free and ``i_push`` is low
   * - ``o_host_waiting``
     - some host read is queued
   * - ``o_over_age``
     - some queued read, the read-modify-write read included, is at or past the age limit
   * - ``o_hit_pending[b]``
     - some queued read that needs DRAM hits the open row of bank b
   * - ``o_pick.last_hit``
     - the pick is a row hit and no other queued read that needs DRAM hits its bank
   * - ``o_pick.tag``
     - ``RD_HOST`` with index 0, ``RD_RMW`` with the write queue entry, or ``RD_SCRUB``

Assertions
~~~~~~~~~~

The queue asserts that a host push comes only with space, that the age ranks of the valid
entries are all different, that a dependency points at a valid, older read of the same ID, that
an ID has at most one tail, that every row-hit flag matches ``i_open_valid`` and ``i_open_row``,
that a bank event is never an ACT and a PRE at once, that the pick is one-hot, that an issue
names the pick and its command, that write mode picks only kept reads, that entry 30 counts
as at or past the limit while a host entry stands behind a forwarded read, and that no read
held off the bank of the next merge read is picked. For scrub it asserts
that a scrub push never comes with a host push, that the scrub read is never picked in write
mode and that it is picked only when no other entry is eligible.

Unit test
~~~~~~~~~

``cml_mc_rdq_tb`` compares every cycle against a model of the pick rules above. The model keeps
reads in push order and bank state from the events, and it finds same-ID order, age and row hits by
itself, without tails, dependencies or flags. It drives random host, forwarded, error,
read-modify-write and scrub pushes, bank events from other units, PRE all, random ready flags, write
mode, ``i_slot_free``, ``i_wrq_data_ready`` and the next merge read's bank, and issues the pick with
or without auto precharge. Scrub offers come independently of host pushes, so some meet one and must
be refused. The model picks the scrub read only in read mode with no other read eligible and never
counts it old. It checks the whole pick, the status outputs, ``o_ret_alloc`` and the copy request.
Each phase ends with a drain in which every pushed read must be served exactly once. Directed tests
cover a pick in the cycle after a push into an idle queue, write mode with a host read and a
read-modify-write read, a scrub read behind a host read and held through write mode, a scrub offer
refused in a host push cycle, a row-hit stream behind an older read of another row, a merge read
behind a read that waits for its ID, a merge read behind a row-hit stream while a forwarded read
waits for it, the hold of the next merge read's bank, and reset in traffic followed by a push in the
first cycle after reset. The model counts entry 30 as past the limit while a forwarded read past the
limit waits, and places it just behind the oldest such read, ahead of the scrub read too when that
is younger than the forwarded read. It holds reads behind that forwarded read, and the scrub read,
off the next merge read's bank. The run fails unless a read was held off that bank, the scrub read
was picked, held by another eligible read, held by write mode and refused on a host push at least
once each, unless a row hit went ahead of an older read past the limit that waited for its ID, and
unless entry 30 went ahead of an older read past the limit. In the row-hit stream every flag is
ready and the age limit is 24, and the older read must be served within 30 cycles of its push.

The merge read case sets the age limit to 8 and opens bank 10 on the line's row. It pushes a
forwarded read of ID 4 whose write queue entry has no data ready, a read of ID 4 to another row
of bank 10, the merge read of that entry and a read of another ID to a third row of bank 10.
Once all four are past the limit, the pick must be the merge read's CAS. When the entry's data
is then made ready, the three host reads must be served within 20 cycles.

The row-hit stream case sets the age limit to 40 and opens bank 9 on row 2. It pushes a
forwarded read whose write queue entry has no data ready, then host reads to row 2 in every
cycle with every pick issued, and after 12 cycles the merge read of that entry to row 6. The
merge read must issue its CAS within 48 cycles of the forwarded read's push. The entry's data
is made ready in the next cycle, and the forwarded read must be served within 52 cycles of its
push.

The next merge read case (``check_next_merge_bank``) sets the age limit to 8 and pushes, with
bank 12 not ready, a read of row 1 of bank 12, a forwarded read whose write queue entry has no
data ready, a read of row 2 of bank 12, a read of bank 13 and a scrub read of bank 12. Entry 30
stays empty, and bank 12 is given as the next merge read's bank. Once all are past the limit
every flag is made ready and every pick issued for 40 cycles. The older read and the read of
bank 13 must be served, and the younger read of bank 12 and the scrub read must get no command.
When the next merge read's bank is withdrawn, the younger read must be served within 12 cycles.

.. list-table::
   :header-rows: 1

   * - Seed
     - Cycles
     - Reads served
     - Row-hit stream wait
     - Result
   * - 1
     - 80,961
     - 9,799
     - 28 cycles
     - PASS
   * - 2
     - 80,955
     - 9,650
     - 28 cycles
     - PASS

Write queue
-----------

``cml_mc_wrq`` holds ``WRQ_ENTRIES`` (48) writes per subchannel. The control state of an entry
is kept in flops: line address, byte-valid mask, poison per word, issue and read-modify-write
state, the count of reads that will copy it, row-hit flags and an age counter. A queue of up to
30 entry numbers keeps the order of merge reads behind forwarded reads. The line data sits
in one 48 by 512-bit single-port RAM behind ``cml_sram_1p``, one line per row, so every buffer
access moves a whole line. The macros have no write mask, so a write that keeps some bytes of a
row is done as a read of the row followed by a write of the merged line. The queue is split into
three files: the entry state and intake (``cml_mc_wrq``), the data buffer
(``cml_mc_wrq_buf``) and the age matrix with the pick (``cml_mc_wrq_pick``).

Intake and merging
~~~~~~~~~~~~~~~~~~

- ``o_wr_ready`` is high when some entry is free, the line-write queue in front of the RAM holds
  at most one line, and no read-modify-write beat 0 waits for its beat 1. A queue whose entries
  are all issued but still held for their readers therefore also stops intake.
- Each merge read owns one line-write slot from its request until its data lands, because a
  landing is pushed without a check. ``o_wr_ready`` also needs the queued lines plus the merge
  reads in flight to stay below four, and a new merge read is requested only while they stay
  below three, so a read and a write taken in one cycle still fit. Without this, several
  landings in a row behind write data and copy reads overflowed the queue.
- A write is also held while the newest entry of its line has a counted reader and
  ``o_data_ready`` of that entry is low. Without this, one-beat writes to the line at the full
  W rate keep a line write in front of the RAM at all times, and the read never gets its copy
  (design-review row MC16). The write is taken in the first cycle with ``o_data_ready`` high,
  so each such merge costs the line a few cycles and the copy can go in between.
- A write to a line that has an unissued entry merges into it. Otherwise it takes the lowest
  free entry. An entry that issues in the cycle the write is taken no longer merges, and the
  write gets a new entry. There is at most one unissued entry per line.
- The scheduler's issue arrives late in the cycle, so the merge and the new entry are both
  prepared without it, and the issue only decides between them at the end. Every write taken
  loads the lowest free entry's address, mask, poison, row flags and age state, even when it
  merges, because a free entry's state is never read. Only its held and newest flags, its merge
  read flag and the counts wait for the issue.
- A look-up in the cycle a write is taken does not see that write.
- A scrub write-back on ``i_wb_valid`` and ``i_wb_req`` is taken (``o_wb_ready``) only in a
  cycle with ``i_wr_valid`` low, an entry free, at most one line in front of the RAM and no
  read-modify-write beat waiting. It shares the intake with host writes through a two-way
  select on ``i_wr_valid``, which keeps one set of line compares. It always takes a new entry,
  becomes the newest entry of its line and is counted, cleared and forwarded like a host write.
  The scrub unit's cancel rules make sure that no unissued entry of the line exists then, and
  the queue asserts it.

The merge rules are applied in the order in which writes are taken and read-modify-write data
lands:

- Bytes: a strobed byte replaces the byte held.
- Poison of a host write: for each word that the write strobes in at least one byte, the word is
  poisoned when the write carries poison for it, or when it was poisoned and the write does
  not strobe all 8 of its bytes. A word that the write does not strobe keeps its poison. A new
  entry starts with no poison.
- Read-modify-write data takes effect in the cycle its beat 1 arrives. Bytes outside the mask
  come from DRAM, and a word that DRAM returned poisoned (uncorrectable or poisoned) becomes
  poisoned unless the mask covers all 8 of its bytes at that cycle. The mask is then full.

Data buffer
~~~~~~~~~~~

Every use of the RAM port goes through a fixed priority. A host write or a landing of
read-modify-write data is pushed into a four-line queue in front of the port. A line that keeps
bytes of the row takes a read and, in the next cycle, the write of the merged line. When a write
data read takes that second cycle, the merged line is kept in the queue and written later.
Each slot of the queue has its own live flag, so the per-entry flags of lines waiting in front
of the RAM are a decode of the four slots' entries with no pointer arithmetic.

Copies go ahead of new line writes. With line writes first, merges into one line at the full W
rate take every port cycle that write data leaves, and a copy that heads the copy FIFO waits for
as long as they last (design-review row MC17). A copy takes at most one port cycle in three, so
line writes still get the rest.

.. list-table::
   :header-rows: 1

   * - Use
     - Port cycles
     - Priority
   * - Write data of an issued WR or WRA
     - 1, in the cycle after the issue
     - 1
   * - Write of a merged line, after its read
     - 1
     - 2
   * - Copy to the read return buffer
     - 1
     - 3
   * - Line write that replaces every held byte
     - 1
     - 4
   * - Read of a line write that keeps bytes of the row
     - 1
     - 4

The WR issued in cycle n reads its line in cycle n+1. Beat 0 goes to the DFI unit from the RAM
output in cycle n+2 and beat 1 from a register in cycle n+3. The poison of both beats is taken
from the entry in cycle n, because the entry can be released at the end of n+2 and used again.
Because the scheduler places WR commands at least two cycles apart, write data takes at most
every second port cycle.

Forwarding and copies
~~~~~~~~~~~~~~~~~~~~~

- A look-up hits the newest held entry of its line, issued or not, and counts one more reader
  of it when ``i_lookup_count`` is high. The top keeps it low for the scrub look-up, which
  only needs the hit. Each entry has a 6-bit reader count, enough for the 30 host reads of the read queue
  and the 16 copies in flight.
- ``o_data_ready[e]`` is high while entry e is held, its mask is full, no read-modify-write of it
  is outstanding and no line write of it waits in front of the RAM.
- Copy requests wait in a 16-entry FIFO and are served in request order. A copy reads the line
  once, with the poison of that cycle, and sends beat 0 then beat 1 on ``o_copy``. The reader
  count drops when beat 1 is taken. A copy returns the entry as it is when the copy reads it,
  which can include a write merged after the look-up, because that write and the read were in
  flight together.
- A copy costs three cycles of ``o_copy`` when ``i_copy_ready`` stays high, since the next line
  is read only as the last beat of the current one is taken.

Release
~~~~~~~

An entry is released at the end of a cycle in which its WR has issued at least two cycles
before, its reader count is zero and no look-up hits it. The earliest release is therefore at
the end of cycle n+2 for a WR issued in cycle n. A reader counted before the release keeps the
entry held, even after its WR has issued, so the entry is never written again before every
counted read has copied it (design-review row MC2).

Read-modify-write
~~~~~~~~~~~~~~~~~

- An entry whose mask is not full asks for its line through ``o_rmw_valid``, ``o_rmw_addr`` and
  ``o_rmw_entry``. One request is offered at a time, in the order given below, and it is held
  until ``i_rmw_ready``.
- A write that fills the mask before the request is offered cancels the request. Once the
  request is offered, the entry waits for the data even if later writes fill the mask.
- When several entries need their line, the entries with a counted reader are offered first,
  in the order in which their first reader was counted, and the others follow, oldest first.
  A forwarded read then waits only for the merge reads already requested and those of entries
  whose first reader came before it, whatever the number or the age of the other partial
  writes (design-review rows MC19 and MC37).
- The reader order is a shift queue of ``RDQ_HOST_ENTRIES`` (30) entry numbers in
  ``cml_mc_wrq_pick``, filled from slot 0. A counted look-up that finds an entry with no
  reader is registered, and the entry joins the queue in the next cycle if its merge read is
  still due and is not taken in that cycle. It leaves from slot 0 when its merge read is taken
  into the request register. The readers of such an entry cannot copy before its data lands,
  and writes to its line are held, so its own merge read is the only way out. Every queued
  entry has its own forwarded read in one of the 30 host entries of the read queue, which
  bounds the depth.
- Slot 0 is offered while the queue is not empty. Otherwise the age matrix picks the oldest
  entry with a counted reader, and with none the oldest entry that needs its line. An entry
  can have a reader without being queued only in the cycle in which it joins, and then every
  queued entry is ahead of it, or the queue is empty and the age matrix finds it as the only
  entry with a reader. The join is registered so that the intake's next state, which depends
  on the scheduler's issue in the same cycle, does not reach the queue's inputs. The queue
  costs 258 flops per subchannel, where a second age matrix ordered by first reader would cost
  2,304.
- ``o_rmw_next_valid`` and ``o_rmw_next_bank`` are registered and give the bank of the next
  merge read for the read queue's hold of that bank. In cycle n+1 they show the request
  register of cycle n+1 when it is valid, and otherwise the entry that the order above picked
  in cycle n. They add 6 flops and a 48-way bank select beside the request path.
- Beat 0 is kept in a register until beat 1 arrives, which can be any number of cycles later
  because the PHY may spread a burst. Intake is held from the cycle after beat 0 up to and
  including the cycle of beat 1, so a host write and the landing never meet on the line-write
  queue. Neither beat is ever refused.
- Writes keep merging into an entry that waits for its data. The entry becomes complete only
  after the data has landed and the merged line is in the RAM.

Scheduler view
~~~~~~~~~~~~~~

- Each entry keeps a bank-open and a row-hit flag. They are set at intake from ``i_open_valid``
  and ``i_open_row`` together with the bank event of that cycle, and follow ``i_bank_event``
  after that.
- The age of an entry is the number of cycles since its write was taken, saturating at 4095.
  A complete, unissued entry whose age is at least ``cfg.age_limit`` is old. An entry that
  waits for its merge read or for a line write in front of the RAM is never old, so it holds
  back no other write. It becomes old in the first cycle it is complete, because its age counts
  from intake.
- An entry is complete when ``o_data_ready`` is high and it has not issued. Because
  ``o_data_ready`` is low while a line write of the entry waits in front of the RAM, a WR never
  reads its line ahead of a merge taken earlier.
- The pick takes complete, unissued entries whose next command has its ready flag high. Old
  entries go first, then row hits, then the rest, and the oldest entry of that class wins by
  the age matrix. A bank that holds an old entry takes no CAS from an entry that is not old.
- A pick made in cycle n is offered in cycle n+1, with the ``need``, ``last_hit`` and
  ``over_age`` of cycle n and the entry's line address. The offer is withdrawn (``valid`` low)
  when the entry is not complete in cycle n+1, and the entry on offer in a cycle is left out of
  the pick made in that cycle. A pick that the rules allow in cycle n must therefore be offered
  in cycle n+1 unless it is withdrawn.
- The withdraw comes from a register. A picked entry is complete, is not the entry on offer and
  so cannot issue, and has no merge read due, so only a host write merged into it in cycle n
  can make it incomplete in cycle n+1. The queue registers the entry that a write merged into
  and compares it with the offered entry, which keeps the data buffer state off the path to
  the scheduler. An assertion checks that this matches the entry's complete flag.
- The offered command can be stale when another command reached its bank in cycle n. The
  scheduler holds every flag of that bank low in cycle n+1 and does not take it.
- ``last_hit`` is set for a row-hit pick when no other unissued entry hits that bank's open
  row. ``o_hit_pending`` covers every unissued entry, complete or not.
- ``o_count`` is the number of unissued entries, registered.
- ``i_write_mode`` is not used, because the scheduler decides whether it takes the write pick.

Bank clears
~~~~~~~~~~~

A counter per bank holds the number of unissued entries of that bank. When a WR or WRA issued
in cycle n leaves its bank with no unissued entry at the end of that cycle, ``o_clear_valid``
and ``o_clear_bank`` are driven in cycle n+1. A write of the same bank taken in cycle n keeps
the bank pending, and no clear goes out for it.

Assertions
~~~~~~~~~~

The queue asserts that no entry is allocated with a nonzero reader count, that a line has at
most one unissued entry, that a look-up and a merge match at most one entry, that the reader
and bank counts never wrap and match the entries, that a clear goes out only for a bank with no
unissued entry, that read-modify-write beats arrive in order for an entry that waits for them,
that no write merges into an entry with a counted reader while its data is not ready,
that the line-write and copy queues never overflow, and that two write data beats never meet.
The reader order is asserted to be packed from slot 0, never to overflow, to hold each entry at
most once and to hold exactly the entries with a counted reader whose merge read is due,
apart from the one joining. The merge read offered must be one that is due. The next merge read shown must be the request's
whenever a request is offered, and must be valid in the cycle after any entry needs its line.
A write-back is asserted to be a whole line, never taken with a host write, never merged and
never taken while an unissued entry of its line exists.

Unit test
~~~~~~~~~

``cml_mc_wrq_tb`` checks the queue against an entry model built from the rules above. It drives
random full, partial and poisoned writes to a pool of 24 lines over 8 banks, scrub write-backs,
look-ups with and without ``i_lookup_count``, copies with random ``i_copy_ready``, read-modify-write
data with poisoned words and random bank events, ready flags and issues. DRAM data and WR data never
overlap on the modelled bus. Each cycle it compares the look-up answer, ``o_data_ready``,
``o_count``, the pick (against the model's pick of the cycle before), ``o_hit_pending``, the write
data at n+2 and n+3, the clears and every copy beat. Each new merge read request must be the model's
choice by the order above, made from the state of the cycle in which it was taken, and
``o_rmw_next_bank`` must be the bank of the offered request or else of the model's choice of the
cycle before. A copy beat must
equal the line of some version of its entry no older than the look-up. After each phase the queue is
drained, and every line in DRAM must equal all accepted writes applied in order. A write taken into
the newest entry of its line while the model holds a counted read and an incomplete line there is an
error. A write-back is offered only for a line without an unissued entry and withdrawn when a host
write to its line is taken first, as the scrub unit does. ``o_wb_ready`` must be low while a host
write is offered or every entry is held, and must not stay low for 100 cycles otherwise. The run
fails unless write-backs were taken, held behind host writes, withdrawn and taken over an issued
entry of the line, unless uncounted look-ups hit, and unless some merge read went ahead of an older
entry with a counted reader, and unless the next merge read was shown from the order while no
request was offered. The directed tests are:

- A counted read is held while its entry issues and new writes fill all 48 entries.
- A forwarded read waits while one-beat writes to its line come every cycle, and must be copied
  within 30 cycles of its copy request.
- A forwarded read of an issued entry waits while one-beat writes merge into another line at
  the full rate, and must be copied within 20 cycles.
- Four partial writes wait with the oldest one's merge read offered. A read then looks up the
  youngest, whose merge read must be offered next.
- Six partial writes wait with the oldest one's merge read offered and held
  (``check_rmw_first_read_order``). Reads are counted on the 5th, 2nd, 6th and 3rd entries, in
  that order, and then once more on the 2nd. The merge reads must follow in the order 5th,
  2nd, 6th, 3rd and then 4th.
- Random traffic in which beat 1 of one merge read in ten comes 2 to 21 cycles after beat 0.

With seed 1, 675 write-backs were taken, 21 of them over an issued entry of their line, 83 offers
were withdrawn after a host write to their line, 1,713 uncounted look-ups hit, 10 merge reads
went ahead of an older entry with a counted reader, and the next merge read was shown from the
order in 5,775 cycles without a request on offer.

Scheduler
---------

Each subchannel has one scheduler (``cml_mc_sched``). In every cycle it chooses at most one
DRAM command, places it at the earliest phase at which every timing rule holds and registers it
on ``o_cmd``. It keeps the open row of each bank, the timing counters
(``cml_mc_sched_timing``), the refresh obligation (``cml_mc_sched_refresh``), the activation
counts and alert back-off (``cml_mc_sched_rfm``), the read or write mode, the update grant and
the return line credits.

Timing counters
~~~~~~~~~~~~~~~

Every rule is a counter of DRAM clocks from the first clock of the current cycle to the first
clock at which the command it guards is allowed. A counter falls by four each cycle and is
raised in the cycle after a command is registered, to the phase of that command plus the rule
length, counted from the command's own cycle. A command can go in phase ``p`` when all of its
counters are at most ``p``, so a rule of 27 nCK after a command in phase 0 lets the next
command go in phase 3 six cycles later. Register values need not be multiples of four.

.. list-table::
   :header-rows: 1

   * - Counter
     - Kept per
     - Raised by
     - Holds
   * - bank ACT
     - bank
     - ACT (the larger of tRC and tRAS + tRP), PRE and PREAB (tRP), RDA (tRTP + tRP), WRA
       (CWL + 8 + tWR + tRP), RFMSB of the bank's BA (tRFMsb)
     - ACT, RFMSB on the banks of its BA, and REFAB, RFMAB, MRW, MRR and MPC on every bank
   * - bank CAS
     - bank
     - ACT (tRCD)
     - RD, WR
   * - bank PRE
     - bank
     - ACT (tRAS), RD (tRTP), WR (CWL + 8 + tWR)
     - PRE, PREAB
   * - group ACT
     - bank group
     - ACT (tRRD_L)
     - ACT
   * - group RD
     - bank group
     - RD (tCCD_L), WR (CWL + 8 + tWTR_L)
     - RD
   * - group WR
     - bank group
     - WR (tCCD_L_WR)
     - WR
   * - ACT
     - subchannel
     - ACT (tRRD_S), and the last four ACTs (tFAW)
     - ACT
   * - RD
     - subchannel
     - RD (tCCD_S), WR (CWL + 8 + tWTR_S)
     - RD
   * - WR
     - subchannel
     - WR (tCCD_S_WR), RD (tRTW)
     - WR
   * - command
     - subchannel
     - REFAB (tRFC), RFMAB (tRFMab), MRW and MPC (tMRD), MRR (tMRR)
     - every command, NOP included

RD and WR include RDA and WRA. A few choices are stricter than the timing table:

- The subchannel counters also apply within a bank group, so a pair in one group waits for the
  larger of the S and L values.
- The CAS spacing in one direction is at least 8 nCK, and RD to WR at least CL + 8 - CWL, so
  two bursts never meet on the data bus whatever the registers hold.
- REFAB, RFMAB, MRW, MRR and MPC wait for the bank ACT counter of every bank, which also holds
  tRC after the last ACT. RFMSB waits for it on the eight banks of its BA, and a REFAB after
  an RFMSB waits for tRFMsb on those banks.

A bank closed by RDA or WRA stays open in the DRAM until its precharge point, the later of the
access rule (tRTP, or CWL + 8 + tWR) and ACT + tRAS. Its bank PRE counter runs to exactly that
point, so PREAB waits for the bank PRE counter of every bank, open or closed, and the update
grant waits until every bank PRE counter has run out. The bank ACT counter holds tRP beyond
the point, which ACT, REFAB, the RFMs, MRW, MRR and MPC wait for.

The counters are 11 bits wide. The longest rule is WRA to ACT, 3 + 255 + 8 + 255 + 255 nCK.

The ready flags are registered at the end of each cycle from the next counter values and the
present open state, so ``o_can_act``, ``o_can_pre``, ``o_can_rd`` and ``o_can_wr`` come straight
from registers. The PREAB readiness over all 32 banks and the flag that every bank PRE counter
has run out are registered the same way. Because a command reaches the counters one cycle late,
the counter arithmetic stays off the path from a queue pick to ``o_cmd``. The flags registered
together with a command are instead held low for every command that shares a rule with it, by
a decode of that command:

.. list-table::
   :header-rows: 1

   * - Command registered
     - Flags held low in the next cycle
   * - ACT to bank b
     - every ACT flag, and every flag of bank b
   * - RD, RDA, WR or WRA to bank b
     - every RD and WR flag, and every flag of bank b
   * - PRE to bank b
     - every flag of bank b
   * - PREAB, REFAB, RFMAB, RFMSB, MRW, MRR or MPC
     - every flag
   * - NOP
     - none

The readiness of our own commands (PREAB, REFAB, RFM, PRE, MRW, MRR, MPC and NOP) is held the same
way for one cycle after any command but NOP, and the flag that every bank PRE counter has run out
is held low for one cycle after an RDA or WRA. Each rule behind this table is at least 8 nCK at the
DDR5-3200 defaults, so the hold costs no cycle there. With shorter register values (tRRD_S below
8 nCK, for example) a command can start one cycle later than the rule allows. The earliest phase of
each command in each bank is registered with the flags, and after a queue pick the phase is a
32-to-1 mux of these.

The read queue's pick is used in the cycle in which it is made, which the 3-cycle idle read
needs. The write queue's pick is registered in ``cml_mc_wrq_pick`` and offered in the next
cycle. The entry on offer is left out of the pick made in the same cycle, because it may issue
then, and the offer is withdrawn when the entry stops being complete (a merge came in). The
scheduler checks the ready flag of the offered command again before it takes it. A write can
therefore lose a cycle when an offer is not taken.

A two-clock command in phase 3 sets a reservation flag, and the command of the next cycle then
moves from phase 0 to phase 1 (design-review row MC4). The ready flags need no change for this,
because every rule is a minimum distance and a command allowed in phase 0 is also allowed in
phase 1.

Choosing a command
~~~~~~~~~~~~~~~~~~

The order in each cycle is:

1. Nothing while the update grant is high.
2. A back-off RFMAB, or the PREAB before it.
3. A refresh owed at the postponement limit, or one that an update request still needs, or the
   PREAB before it.
4. The update grant once every bank is closed and past its precharge point, or the PREAB
   before it.
5. An RFM forced by a bank at RAAMMT, or the PREAB or PRE that closes its banks.
6. A software command, or the PREAB that must close the banks before it. In normal mode it
   waits while ``i_rdq_over_age`` is high, and it is kept in its slot until it can go.
7. Any other refresh, or the PREAB before it.
8. A queue pick. In read mode only the read queue pick is taken. In write mode the write queue
   pick goes first and the read queue pick (read-modify-write reads only) takes the cycles it
   leaves. A read pick that lost to a write goes first in the next cycle, because partial
   writes wait for these reads. The write side sees only that registered flag, never the read
   pick of the same cycle, which keeps the read queue's pick off the write queue's issue path.
9. An RFM for a bank at RAAIMT, only when its banks are already closed.
10. A PRE of an open bank that neither queue hits, only with ``adaptive_page``.

Items 2 to 5 also hold the queues: from the next cycle every ready flag is low, or for an RFMSB
only the flags of the eight banks of its BA. A back-off goes ahead of the refresh at the limit
because its deadline is tens of cycles away, while a refresh at the limit still has a whole
tREFI.

While a software command other than NOP or a refresh waits, the ready flags go low from the
next cycle. The queues then pick nothing that needs DRAM, so a stream of row hits cannot keep
pushing the PREAB back. Reads that need no DRAM (``no_dram``) still issue. A read at its age
limit lifts the hold of a software command, so the queues can serve it. A read at its age
limit then waits for at most the software command already placed, and a loop of software
commands cannot push a refresh past the limit.

The DFI is ready when DFI init is complete and ``i_dfi_reset_n`` is high. A command is chosen
only in a cycle in which ``i_dfi_reset_n`` is high and the DFI was ready in the cycle before,
whether it comes from a queue, from software, or from refresh, refresh management, a back-off
or an update.

The DRAM reset closes every bank. In every cycle with ``i_dfi_reset_n`` low the scheduler sends
a PRE all on ``o_bank_event`` and clears ``o_open_valid`` for the next cycle, so the queues drop
their row-hit flags and an update requested then is granted with no PREAB. The per-bank timing
counters keep running, which can only delay the first commands after the reset. The owed
refreshes, the refreshes taken for an update grant, the RAA counts and a back-off in progress
are cleared while the DFI is not ready.

Queue commands are taken whenever the DFI is ready, whatever ``normal_mode`` is. The host stops
taking requests when normal mode is left, and the scheduler drains what was accepted. A host
read is taken only while ``o_slot_free`` is high. The scheduler issues the pick unchanged, and
a pick whose ready flag is low is not taken.

With ``adaptive_page`` set, a row hit becomes RDA or WRA when the pick has ``last_hit`` set and
the other queue has no hit pending on that bank.

Read and write mode
~~~~~~~~~~~~~~~~~~~

``o_write_mode`` is high during a drain, and also whenever no host read waits and the write
queue is not empty. A drain starts and ends as below, with ``i_wrq_count`` as the count.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Condition
   * - no drain
     - drain
     - count at least ``drain_high`` and ``i_rdq_over_age`` low
   * - drain
     - no drain
     - count at most ``drain_low``, or ``i_rdq_over_age`` high
   * - either
     - no drain
     - the DFI not ready

The age limit ends a drain and also keeps a new one from starting, so a read at the limit is
served in read mode (design-review row MC3). A drain can start again in the cycle after the
last read at the limit has issued.

Refresh
~~~~~~~

The tREFI clock counts DRAM clocks and keeps the remainder of each interval. It starts in the
first cycle in which ``refresh_enable`` and ``normal_mode`` are both set, and the first REFAB
falls due ``t_refi`` nCK after the first clock of that cycle. It then runs while
``refresh_enable`` is set and the DFI is ready, also after normal mode is left, so queued
requests drain with the DRAM refreshed. Clearing ``refresh_enable``, clearing ``dfi_reset_n`` or
losing DFI init stops it, and it starts again with the next cycle of normal mode with refresh
enabled. We stop it when the DFI is no longer ready because software must initialize the DRAM
again after that, and software owns refresh while it does.

Each interval adds one owed refresh, and each REFAB takes one away, from hardware or software.
The rules hold the count between -4 and 4. The 4-bit counter saturates at -4 and at 7 instead
of wrapping, so a software REFAB against the rules beyond four ahead is not counted.

A refresh is wanted when four are owed, or when at least one is owed and no host read waits.
Refreshes are therefore postponed while reads wait and pulled in as soon as the read queue
holds no host read. A refresh at the limit also goes before a waiting software command. The hardware never refreshes ahead of the schedule. Once four are owed, a
whole tREFI remains to place the REFAB before a fifth falls due, which covers the longest PREAB
wait (write recovery) many times over.

Refresh management
~~~~~~~~~~~~~~~~~~

``cml_mc_sched_rfm`` keeps the RAA count of each bank, 10 bits saturating at 1023. The counts
follow the command on ``o_cmd``, so they lag the choice by a cycle, which the flag hold after an
ACT covers. An ACT adds one, a REFAB takes ``raa_ref_dec`` from every bank, an RFMAB takes
``raaimt`` from every bank and an RFMSB takes ``raaimt`` from bank BA of every bank group, none
below zero. The counts run whether or not ``rfm_enable`` is set and are cleared while the DFI is
not ready.

With ``rfm_enable`` set, two registered flags come from the next counts:

- ``want``: some bank is at ``raaimt`` or more. An RFM then goes in a cycle in which nothing
  else is chosen, if its banks are closed and their tRP has passed (item 9). We never close a
  bank for it.
- ``force``: some bank is at ``raammt`` or more. That bank gets no ACT (its ACT flag is held
  low) and the RFM goes as item 5. For an RFMSB the scheduler holds the flags of the eight banks
  of its BA and closes the open ones with PRE, one a cycle. For an RFMAB it holds every flag and
  closes the banks with PREAB. Such an RFM pulses ``o_rfm_forced_event``.

The bank address of an RFMSB comes from the lowest bank that is at ``raammt``, or else at
``raaimt``. An RFM is RFMAB when ``rfm_all`` is set. Every RFM pulses ``o_rfm_event``.

Alert back-off
~~~~~~~~~~~~~~

With ``prac_enable`` set, a rising edge of ``i_alert`` starts a back-off that owes
``abo_rfms`` RFMAB (0 counts as 1) and loads a deadline counter with ``abo_window``. While
RFMAB are owed the queues are held and the RFMAB go as item 2, at the earliest time the timing
allows. Each RFMAB on ``o_cmd`` pays one off, except one in the cycle of the edge, because the
DRAM may have seen that command before its alert. An edge during a back-off starts a new one,
because the DRAM raises a new alert only after it has taken the RFMs of the last one.
``o_backoff_event`` pulses once per back-off.

We place the RFMs at once rather than at the last moment before the deadline. The deadline
cannot be met after a refresh-class command that is still in its hold, so waiting would only
add cases that miss it.

Update windows
~~~~~~~~~~~~~~

``i_upd_req`` from the DFI unit holds the queues from the next cycle. When it rises with three or
more refreshes owed, one refresh (two at four owed) is due before the grant, and ticks during
the wait add none. The scheduler then closes the banks with PREAB and raises ``o_upd_grant`` in
the cycle after the one in which every bank is closed, every bank PRE counter has run out and no
command is chosen. A bank closed by RDA or WRA therefore holds the grant until its precharge
point. The PREAB of an update waits for the DFI like every other command. While the grant
is high nothing is chosen. The grant falls in the cycle after ``i_upd_req`` falls, and commands
are chosen again from that cycle on.

Back-off RFMs go before the grant, and an alert seen in the cycle of the grant decision holds
the grant back. A refresh due at the limit goes before it as well. A forced RFM waits for the
end of the window, since a bank at RAAMMT only delays its own ACT.

``o_refresh_gap`` is high in every cycle after a REFAB or RFMAB on ``o_cmd`` whose first DRAM
clock falls inside its tRFC or tRFMab.

Software commands
~~~~~~~~~~~~~~~~~

``i_sw_cmd_valid`` is a level, and the command is taken once. ``o_sw_cmd_done`` is high in the
cycle in which ``o_cmd`` holds the command, and the registers must drop the valid by the end of
that cycle, because the scheduler ignores it only in that cycle. MRW, MRR, MPC and REFAB need
every bank closed, so the scheduler places a PREAB of its own first when a bank is open, which
also covers a host ACT between a software PREAB and the command. The PREAB is placed again
when a read at its age limit has opened a bank in the meantime. MRR carries the tag
``RD_MRR``. Commands other than NOP wait for the DFI to be ready, so a command written while
``dfi_reset_n`` is clear stays in its slot with ``SW_STATUS.busy`` set until it is set again and
DFI init is complete. A NOP respects tRFC, tMRD and tMRR, and while the DFI is not ready it
completes without reaching the DFI, so the slot can always be cleared. A command code outside
the software set is placed as NOP.

Return lines
~~~~~~~~~~~~

The scheduler counts the lines in use. It adds one for every host read it issues (a CAS of a
read that is not kept, or a ``no_dram`` read) and takes one away for every ``i_ret_free``
pulse. ``o_issue_slot`` is the next line of the ring, and ``o_slot_free`` is registered from
the count of the next cycle.

Assertions
~~~~~~~~~~

The scheduler asserts that no command starts in a phase held by the second clock of the last
command, that RD, RDA, WR and WRA go to an open bank on its open row, that ACT goes to a closed
bank and PRE to an open one, that REFAB, MRW, MRR and MPC go with every bank closed, that a
host read issues only with a free line and a line is freed only when one is in use, that at most
four refreshes are owed, that the owed count never falls below -4 and holds at -4 and 7 instead
of wrapping, that no software command is placed while a refresh is at the limit or a read is at
its age limit in normal mode, that a wanted refresh stops DRAM commands of the queues from the
next cycle, that only one queue issues in a cycle, and that ``o_sw_cmd_done`` is a single-cycle
pulse. For the second half it asserts that RFMAB goes with every bank closed and RFMSB with the
banks of its BA closed, that no command is chosen while the grant is high and no bank is open
or waits for its precharge point then, that no command is chosen while ``i_dfi_reset_n`` is
low, that every bank is closed in the cycle after one with ``i_dfi_reset_n`` low, that the
grant falls after the request, that no grant is decided with a back-off RFM owed
or four refreshes owed, that no ACT is chosen after a back-off deadline with RFMs owed, and that
no ACT goes to a bank at RAAMMT. ``cml_mc_sched_rfm`` asserts that an ACT on ``o_cmd`` finds its
bank below ``raammt``, and ``cml_mc_sched_timing`` that a PREAB goes no earlier than the PRE
counter of any bank allows.

Unit test
~~~~~~~~~

``cml_mc_sched_tb`` drives the scheduler from a model of both queues. The model picks by the
queue rules (an entry at the age limit first, then row hits, then the oldest, only commands
whose ready flag is high) and offers write picks in both modes. A timing checker written from
the DRAM timing table of the specification checks every command on ``o_cmd`` in nCK, phase
included, along with the bank state and the refresh obligation at every tREFI. The testbench
also checks the bank events and open rows, that each issue names the pick unchanged, the choice
of RDA or WRA, read tags and return lines in ring order, ``o_slot_free``, every software command
and ``o_write_mode`` against its own model of the drain rules. It runs these phases:

- Init mode: a NOP before DFI init, an MRW and a queued read held until the DFI is ready, MRW,
  MPC, MRR, PREAB, REFAB and NOP at their spacing with the read served between them, and an
  MRW in normal mode with banks open.
- DRAM reset: in init mode with DFI init complete, ``i_dfi_reset_n`` low, an MRW (MR 0x21,
  operand 0x5A) and a queued read must stay unplaced for 40 cycles, and both must go once
  ``i_dfi_reset_n`` is high again.
- Banks over a DRAM reset: bank 9 is left open by the open page policy, then
  ``i_dfi_reset_n`` is cleared and six reads to its row are queued. A PHY update requested then
  must be granted within 200 cycles, and the reads must open the row again with an ACT once
  ``i_dfi_reset_n`` is high.
- Idle read: the ACT must be registered in the cycle in which the read is first picked.
- Auto-precharge: a software PREAB written in the cycle after an RDA (7 cycles after its ACT),
  a refresh that falls due while the read waits for its RDA, with another bank kept open by a
  write entry that never completes, and a PHY update request in the cycle after a WRA. The
  PREABs and the grant must wait for the precharge point, and each case fails unless it fell
  due before that point.
- Random reads, full and partial writes and forwarded reads with the default timing over 32 and
  over 8 banks, then with odd timing values drawn from the seed, with both page policies and
  refresh on.
- Drains entered at ``drain_high`` and left at ``drain_low``, and drains ended by the age limit
  under a write stream that never lets the queue fall to ``drain_low``.
- Refresh with reads always waiting, which must postpone to four owed, and then idle, which must
  pull every owed refresh in.
- Normal mode cleared with reads, full writes, a partial write and a forwarded read queued.
  Every request must complete, and at least three refreshes must follow in four idle intervals.
- Back-to-back MRW for six intervals with four refreshes owed and reads arriving. The refresh
  check must hold, a refresh must go at the limit, and no read may wait more than 600 cycles
  past its age limit.
- Four software REFAB pulled in, then a fifth against the rules. No hardware refresh may follow
  within four intervals, and the checker allows one refresh beyond the pull-in limit here.
- Traffic over six banks with RAAIMT 6, by RFMSB and by RFMAB. Every RFM must cover a bank at
  RAAIMT, and after 2,000 idle cycles no bank may be left at RAAIMT.
- One bank hammered with row conflicts under the open page policy and with refresh off, while
  other banks of its BA stay open, with RAAIMT 4 and RAAMMT 8, by RFMSB and by RFMAB. A forced
  RFM must occur.
- Random alerts over mixed traffic with one RFMAB per back-off and a 72-cycle window, and with
  four RFMAB of 100 nCK and a 180-cycle window. Then an alert raised in each of four drains.
- Random update windows of 4 to 40 cycles over mixed traffic, two requests with four refreshes
  owed, eight requests a few cycles into a back-off, and windows with RFMSB and alerts at once.

The timing checker also keeps its own RAA count per bank from the commands and fails an ACT to
a bank at RAAMMT, an RFMAB or RFMSB with a bank of its set open or within tRP, an ACT within
tRFMsb, and an RFM that covers no bank at RAAIMT and pays off no back-off. A forced RFM must
cover a bank at RAAMMT, and ``o_rfm_event`` must match the RFMs on ``o_cmd``. A model of the
DRAM raises the alert and drops it one to four cycles after the last RFMAB it needs, and it
raises the next alert no sooner than the specification's spacing for refresh allows. It fails
the last RFMAB after cycle a + ``abo_window`` (extended by a running hold and by update windows,
as the specification allows) and an ACT after cycle a + ``abo_window`` with RFMs owed. An
update grant must follow a request, carry no command and no open bank, come within the
specification's grant bound, and find at most three refreshes and no back-off RFM owed. The
checker takes a bank closed by RDA or WRA as open until its precharge point, and fails a PREAB
before that point and an update grant in a cycle that starts before it. It also fails every
command on ``o_cmd`` in a cycle after one with ``i_dfi_reset_n`` low, since the DFI unit drives
``dfi_reset_n`` one cycle late, and a queue issue in a cycle with ``i_dfi_reset_n`` low. A
cycle with ``i_dfi_reset_n`` low must carry a PRE all on ``o_bank_event``, and it closes every
bank of the checker.
``o_refresh_gap`` is checked cycle by cycle against the REFAB and RFMAB on ``o_cmd``.

The test fails if any phase, two-clock command in phase 3, drain exit of either kind, RDA or
WRA, read-modify-write read in write mode, postponed or pulled-in refresh was never seen.

.. list-table::
   :header-rows: 1

   * - Seed
     - Reads
     - Writes
     - Cycles
     - Longest read wait, age limit 150
     - RFMs (forced)
     - Alerts
     - Windows
     - Longest grant wait, PRAC off
   * - 1
     - 23,037
     - 21,265
     - 168,528
     - 247 cycles
     - 245 (82)
     - 79
     - 79
     - 28 cycles
   * - 2
     - 24,252
     - 21,685
     - 167,559
     - 245 cycles
     - 239 (92)
     - 77
     - 73
     - 58 cycles

DFI unit
--------

The DFI unit places the scheduler's command on the four phases, holds write data from the
write queue until the PHY write latency, raises the read enables and turns the returned phases
into decoded AXI beats. It contains the subchannel's ``cml_mc_ecc``. The eight-phase data
windows of writes and reads are scheduled by two instances of ``cml_mc_dfi_window``. In this
section cycle n is the cycle in which a command is on ``i_cmd``, one after the scheduler
issued it.

Commands
~~~~~~~~

There is no register on the command path. ``i_cmd`` comes from the scheduler's register, and
its CA words are decoded and driven in the same cycle, so an ACT picked in cycle n is on DFI in
cycle n+1. The first CA word goes on phase ``i_cmd.phase`` with ``dfi_cs_n`` low and the
second on the next phase with ``dfi_cs_n`` high. A two-clock command in phase 3 leaves its
second word in a register that drives phase 0 of the next cycle. Every other phase carries
``dfi_cs_n`` high and all CA bits high.

Write data
~~~~~~~~~~

- A WR or WRA in phase p of cycle n opens a write window at DRAM clock 4n + p +
  ``t_phy_wrlat``. The window unit keeps a four-bit enable mask per future cycle in a shift
  register and reports the masks one cycle ahead.
- The line's two beats arrive from the write queue in cycles n+1 and n+2 and are stored,
  unencoded and with their poison flags, in an eight-beat store in flops.
- In each cycle the enables of the next cycle take words from the store in order, one word per
  enabled phase, from the head beat and the beat behind it. The four words go through the
  encoder, whose output register drives ``o_dfi_wrdata``, and ``o_dfi_wrdata_en`` is
  registered in step with it.
- A beat stays in the store until the cycle before its last phase. The scheduler places WR
  commands at least two cycles apart, so with eight entries the store covers a
  ``t_phy_wrlat`` of 16 to 36. An assertion checks the range at every WR.

Read enables and capture
~~~~~~~~~~~~~~~~~~~~~~~~

- RD, RDA and MRR open a read window at DRAM clock 4n + p + ``t_rddata_en``. The window
  register is the ``o_dfi_rddata_en`` output, so ``t_rddata_en`` must be at least 4. The shift
  register has 66 entries, which covers the whole 8-bit field.
- Each of these commands pushes its tag into a 19-entry FIFO (``cml_fifo``), and the tag is
  popped with word 7 of its burst.
- Every valid phase carries one whole 64-bit word with its check bits, so after the nibbles are
  paired its 80 bits are one codeword. Valid phases are numbered in order across cycles, as
  words 0 to 7 of the burst at the head of the tag FIFO. A four-word stage register keeps the
  words of an AXI beat that is not complete yet.
- In the cycle that brings word 3 or word 7, the beat's four codewords are taken from the stage
  and the current phases and enter the decoder with no register in between. The decoded beat
  is on ``o_rd_beat`` two cycles later with the head tag, so the host gets a beat two cycles
  after the cycle of its last valid phase. The tag is popped with word 7.
- Each tag FIFO entry also holds the read's DRAM address, 37 bits in all. Tag, beat number and
  address follow the decoder through two registers, and ``o_ecc_event`` is built from them and
  the decoder's per-word status, device and syndromes in the cycle of ``o_rd_beat``. It is
  valid only when a word of the beat is not clean.
- The decoder's mark is ``i_cfg.mark_valid`` and ``i_cfg.mark_device`` of subchannel
  ``SUBCH_ID``.
- An MRR burst is not decoded. Bits [7:0] of its word 0 (DQ[7:0] of the first beat) are
  registered onto ``o_mrr_data`` with ``o_mrr_valid`` in the cycle after its word 3, and it
  gives no ECC event.
- Valid phases are dropped while the tag FIFO is empty. A PHY that is not reset with the
  controller can still return the tail of a burst after reset, and counting those words would
  shift every later burst (design-review row MC15).

The tag FIFO cannot overflow within the specified ranges. A command in cycle n, phase 3, with
``t_rddata_en`` of 48 and a PHY read latency of 64 nCK has its word 7 at DRAM clock
4n + 3 + 48 + 64 + 7 = 4n + 122, which is in cycle n+30. Its tag is therefore held for at most
31 cycles. Reads and MRRs are at least 8 nCK (two cycles) apart, so at most 16 tags are held at
once, three fewer than the FIFO holds.

Note that there is no register between ``i_dfi_rddata`` and the syndrome trees, because a
capture register would put the first R beat one cycle past the idle read target. In a generic
mapping to two-input gates (Yosys ``abc -g``) the deepest path of the unit is 24 gates, from
the write window register through the word select and the encoder, and the read input path is
no longer.

Init and updates
~~~~~~~~~~~~~~~~

``o_dfi_reset_n``, ``o_dfi_init_start`` and ``o_init_complete`` are ``i_dfi_reset_n``,
``i_init_start`` and ``i_dfi_init_complete`` registered once. ``o_dfi_reset_n`` is held high
while a read command is registered or a read tag waits for its data, because data lost to a
DRAM reset would leave its tag for the data of a later read.
``o_alert`` is the OR of the four low ``i_dfi_alert_n`` phases, registered once and passed on
whatever ``prac_enable`` is. The scheduler gates it.

Both updates run in one state machine, so they can never overlap.

.. list-table::
   :header-rows: 1

   * - State
     - ``o_upd_req``
     - Leaves for
   * - ``UPD_IDLE``
     - 0
     - ``UPD_PHY_WAIT`` on a PHY request, else ``UPD_CTRL_GAP`` when a controller update is due
   * - ``UPD_PHY_WAIT``
     - 1
     - ``UPD_PHY_ACK`` on grant and a quiet bus, ``UPD_IDLE`` if the PHY drops its request
   * - ``UPD_PHY_ACK``
     - 1
     - ``UPD_IDLE`` when the PHY drops its request
   * - ``UPD_CTRL_GAP``
     - 0
     - ``UPD_PHY_WAIT`` on a PHY request, ``UPD_CTRL_WAIT`` on ``i_refresh_gap``
   * - ``UPD_CTRL_WAIT``
     - 1
     - ``UPD_PHY_WAIT`` on a PHY request, ``UPD_CTRL_REQ`` on grant and a quiet bus
   * - ``UPD_CTRL_REQ``
     - 1
     - ``UPD_IDLE`` after ``ctrlupd_time`` cycles

The two controller-update states also return to ``UPD_IDLE`` when ``ctrlupd_enable`` is
cleared. ``o_upd_req``, ``o_dfi_phyupd_ack`` and ``o_dfi_ctrlupd_req`` are registered from the
next state, so the DFI outputs come straight from flops.

The bus is quiet when both window units have no enable left (``o_busy`` of
``cml_mc_dfi_window``), ``o_dfi_wrdata_en`` is low, the tag FIFO is empty and no second CA word
is pending. An empty tag FIFO means that the PHY has returned word 7 of every read, so read
data of an earlier command cannot arrive in the window. The interval counter is 20 bits and
stops at ``ctrlupd_interval``, and it is cleared when an update ends or the enable is low.

Assertions
~~~~~~~~~~

The unit asserts that no command starts on the second clock of a phase-3 command, that every
command is a known one, that ``t_phy_wrlat`` is in its range at every WR, that write beats
arrive in beat order, that the write store never overflows and holds every word that an
enabled phase takes, that two windows of one kind never share a phase, that the tag FIFO
never overflows, and that valid read phases that are kept never belong to more bursts than
there are tags. For the updates it asserts that no command arrives while the grant is high,
that the grant stays high through an update window, that the PHY acknowledge and the
controller request are never high together, that no command or data phase is driven in an
update window, and that an ECC event comes only with a read beat.

Unit test
~~~~~~~~~

``cml_mc_dfi_tb`` drives random commands with random fields and checks every phase of every
cycle against the command encoding table of the interface specification, the write windows and
their data against a table-based GF(2^8) encoder, and the read enables. It acts as the write
queue, delivering beats in cycles n+1 and n+2, and as the PHY, returning each burst in order
after a random latency of up to 80 DRAM clocks with valid phases that start at any phase and
may have gaps. Read words carry random single- and two-symbol errors and poison, and every
decoded beat is compared with a table-based decoder, its tag and beat number, and the cycle two
after its last valid phase. The phases are:

- Commands forced into each phase in turn, then random phases, with every command seen in every
  phase at the end.
- Writes at ``t_phy_wrlat`` of 16 to 20, 23, 24, 29, 32, 35 and 36, up to one every two
  cycles.
- Reads at ``t_rddata_en`` of 4, 5, 26, 27, 64 and 255, back to back and with long gaps.
- MRR among reads, then a mix of everything.
- Reset in traffic, with a read issued in the first cycle after reset.
- Reset with no read queued, after which the PHY returns five stray valid phases before the
  next read. Every later burst must decode as in the model.
- Reads with devices 0, 3, 6 and 9 marked in this unit's subchannel and another device marked
  in the other one, with 40% of the words carrying an error on the marked device, half of them
  with a second error on another device.
- PHY and controller updates in traffic. The testbench acts as the scheduler, granting after a
  random delay of up to 20 cycles, dropping the grant in the cycle after the request falls and
  issuing nothing while it is high. The PHY requests updates at random and holds its request
  for up to 12 cycles after the acknowledge. Controller updates run every 400 cycles with a
  16-cycle window, then every 50 cycles with a one-cycle window at write and read latencies of
  36 and 64, with refresh gaps of 20 to 60 cycles at random.

Throughout, ``dfi_alert_n`` phases go low at random and ``o_alert`` is checked against them one
cycle later, and so are ``o_dfi_init_start`` and ``o_init_complete`` against their inputs,
which toggle at random. ``o_dfi_reset_n`` must follow its input one cycle later, except that it
may stay high while a read of the testbench has not yet given its data out. Every decoded beat's ECC event is compared with the model's
status, device and syndromes, the read's tag kind, DRAM address and beat, and a beat with only
clean words must give no event. In every update window the testbench checks that no command, write
data or read enable phase is driven and that the PHY has no read data left to return, that the
acknowledge and the controller request never overlap, that the grant is high, that a PHY request
reaches ``o_upd_req`` in the next cycle, that the acknowledge comes within three cycles of a
granted, quiet bus, that a controller update starts no earlier than the interval after the last one
and only after a refresh gap, and that it lasts ``ctrlupd_time`` cycles.

.. list-table::
   :header-rows: 1

   * - Seed
     - Writes
     - Read beats
     - Words corrected
     - Words detected
     - Words poison
     - ECC events
     - MRR values
     - PHY updates
     - Controller updates
   * - 1
     - 10,410
     - 23,456
     - 18,061
     - 8,230
     - 3,583
     - 17,284
     - 1,701
     - 80
     - 32
   * - 2
     - 10,279
     - 23,220
     - 17,817
     - 8,143
     - 3,474
     - 17,187
     - 1,648
     - 99
     - 31

The longest wait from a PHY request to its acknowledge was 40 and 44 cycles, with grant delays
of up to 20 cycles and data of earlier commands still in flight.

Chipkill code
-------------

``cml_mc_ecc`` encodes and decodes one AXI beat of four words. The code, the poison pattern
and the rates are in the interface specification. There is no table of logic. The powers of
alpha and the encoder weights are localparams computed by functions at elaboration, and every
product has one constant operand, so each becomes an XOR network.

- Encoder. For each word, c_8 is the XOR of the eight data bytes, each multiplied by its weight
  (alpha^i + alpha^9) / (alpha^8 + alpha^9), and c_9 is c_8 XOR the byte sum. A poisoned word
  has 0xFF XORed into both. The codeword is registered, so the encoder takes one cycle.
- Decoder stage 1. S0 and S1 of each word are computed and registered with the data bytes.
  The mark (``i_mark_valid``, ``i_mark_device``) is decoded to a ten-bit one-hot vector and
  registered with them, so the four words of a beat share one mark. A device number above 9
  gives an empty vector.
- Decoder stage 2, unmarked. S1 is compared with the ten products S0 alpha^j at once. With S0
  nonzero at most one product matches, and that position is the one to correct. Both
  syndromes zero is clean, S0 = 0 with S1 = 0x51 is poison, and anything else is detected.
- Decoder stage 2, marked. The product of the marked position is picked from the same ten
  products by an AND-OR select on the registered one-hot vector and XORed into S1, which gives
  the residual R. R is compared with zero and with 0x51, and the marked position is the one
  to correct in both cases. The erasure therefore adds a ten-way AND-OR and one XOR level in
  front of an 8-bit compare, next to the existing compare of S1 with the products.
- A position below 8 has S0 XORed into its byte. The status, the corrected device (zero unless
  corrected) and {S1, S0} are registered with the data, so the decoder still takes two cycles.
  ``o_dec_corrected`` and ``o_dec_poison`` are decoded from the status register.

In a generic mapping to two-input gates (Yosys ``abc -g``) the deepest path of the unit grew
from 13 to 20 gates with the erasure. It now runs from ``syn1_r`` through the residual compare
and the status to ``o_dec_device``, a register-to-register path. The deepest path of the whole
DFI unit in the same mapping is 25 gates with the erasure, the ECC events and the updates in,
against 26 before them, so the erasure does not set the unit's critical path.

The unit asserts that the mark vector is one-hot or empty, that at most one position matches,
that a marked word only ever corrects the marked position, and that a word is only corrected
with a status of clean, corrected or poison.

``cml_mc_ecc_tb`` checks every encoded word and every decoded word's data, status, device and
syndromes against its own GF(2^8) model, built from log and antilog tables at time 0. It
locates an unmarked error from log S1 minus log S0, which the design never computes, and
forms the marked residual with table products. It sends random words with and without gaps,
every single-symbol error on six base words, 4,000 random single errors, every two-symbol
pattern once, poisoned words and every single-symbol error on poisoned words. With each device
marked in turn it sends every error on the marked device alone, every error on it in a
poisoned word, every single error on each other device in a poisoned word, and every pair of
an error on the marked device (zero included) and a nonzero error on each other device. Then
come 20,000 words under a mark that changes from beat to beat, device numbers 10 to 15
included, and a reset in traffic with a beat in the first cycle after it. The four stated
counts below must equal the specification's figures.

.. list-table::
   :header-rows: 1

   * - Case
     - Patterns
     - Result (seeds 1 and 2)
   * - Single-symbol error
     - 19,300
     - every one corrected
   * - Two-symbol error
     - 2,926,125
     - 2,834,325 detected, 91,800 miscorrected (3.14%)
   * - Poisoned word
     - 2,000
     - every one uncorrectable
   * - Poisoned word with a single-symbol error
     - 2,550
     - 90 corrected (3.53%), 2,460 detected
   * - Two-symbol error, status detail
     - 2,926,125
     - 2,834,280 detected, 45 poison, 91,800 corrected
   * - Marked device, error on it alone
     - 2,550
     - every one corrected on the marked device
   * - Marked device and one other device
     - 5,875,200
     - 5,852,160 detected, 23,040 poison (1 in 255), none clean or corrected
   * - Marked device, poisoned word with any error on it
     - 2,560
     - every one poison
   * - Marked device, poisoned word with an error on another device
     - 22,950
     - 90 corrected (0.39%), 22,860 detected
   * - Mark changing from beat to beat, random errors
     - 20,000
     - every word as the model (seed 1: 27 clean, 6,717 corrected, 13,009 detected, 247
       poison)

Each seed runs in about 20 s of simulation on one core.

Scrub unit
----------

``cml_mc_scrub`` is one instance for both subchannels. It holds the patrol position and its
interval timer, and for each subchannel one line in flight, the demand judge of host reads and
a demand queue of four lines. It reaches the rest of the controller only through the read
queue's kept scrub entry, the write queue's write-back port and the count pulses to the
registers.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``o_scrub_valid``, ``o_scrub_addr``, ``i_scrub_ready``
     - out, out, in
     - scrub read into entry 31 of the read queue, held until taken
   * - ``i_lookup_hit``
     - in
     - write queue look-up of ``o_scrub_addr`` in the push cycle
   * - ``i_host_write_valid``, ``i_host_write_addr``
     - in
     - host write taken by the write queue (``wr_valid`` and ``wr_ready``)
   * - ``i_rd_beat_valid``, ``i_rd_beat``, ``i_ecc_event``
     - in
     - decoded read beats of the DFI unit with their word statuses
   * - ``o_wb_valid``, ``o_wb_req``, ``i_wb_ready``
     - out, out, in
     - write-back into the write queue
   * - ``o_scrub_line``, ``o_scrub_writeback``, ``o_scrub_cancel``, ``o_scrub_drop``
     - out
     - one-cycle count pulses per subchannel, registered
   * - ``o_scrub_pass``
     - out
     - one-cycle pulse when a pass ends, one for both subchannels

Every port but ``o_scrub_pass`` is an array over the two subchannels. The top drives the write
queue look-up with the scrub address in a cycle without a host push and keeps
``i_lookup_count`` low then, so a scrub look-up never counts a reader. The read queue keeps
``o_scrub_ready`` low in every host push cycle, so the two look-ups never meet.

Patrol
~~~~~~

The position is a 28-bit line index and a subchannel bit. A 24-bit timer counts the cycles
since the last due time and restarts at 1 when it reaches ``scrub_interval``, whether or not a
start is made then. A 4-bit backlog counts the due times not yet served and saturates at 15.
A start is made in the first cycle with a due time or a nonzero backlog in which the line of
the position's subchannel is idle, so a late start does not move later due times. The start
loads that line with the address and moves the position to the other subchannel, or to the
next index after subchannel 1. A line of subchannel 1 whose index is at or above
``scrub_last`` is marked as the end of the pass, and the index then wraps to ``scrub_first``.
Reset and a clear
``scrub_enable`` park the position at ``scrub_first`` with the timer and the backlog at 0.

Patrol serves one line at a time per subchannel. This is the intended design, because the
interval is far longer than a read. Demand lines use the same line in flight, which keeps the
unit small, and a full demand queue drops requests, as the specification allows.

Line in flight
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - Drives
     - Next
   * - idle
     -
     - push on a patrol start for this subchannel, else on a queued demand line (popped)
   * - push
     - ``o_scrub_valid``
     - read when ``i_scrub_ready`` is high
   * - read
     -
     - at beat 1 of the ``RD_SCRUB`` data: idle, or write (see below)
   * - write
     - ``o_wb_valid``
     - idle when ``i_wb_ready`` is high, or on a host write to the line (cancel)

At beat 1 the line goes idle if any of its words is detected or none is corrected. A corrected
line with its cancel flag set, or with a host write to the line in that cycle, goes idle with a
cancel pulse. Any other line goes to write. The cancel flag is cleared in idle, loaded in the
push cycle from ``i_lookup_hit`` or a host write to the line, and set in read by any host write
to the line. The write queue refuses a write-back in a cycle with a host write offered, so in
write a host write to the line always comes before the write-back is taken.

The line register holds 512 data bits and 8 poison flags per subchannel, written beat by beat.
A word's flag is set when its status is poison. ``o_wb_req`` comes straight from the register
with every strobe set. Word statuses come from ``i_ecc_event``, taken as clean when the event
is not valid. ``i_rd_beat`` gives only the tag, the beat number and the data.

Demand requests
~~~~~~~~~~~~~~~

- A host read is judged on both beats. Beat 0 leaves two flags (a word corrected on a device
  that is not the marked one, a detected word) and the event address. Beat 1 completes the
  judgement, and a request is registered when ``demand_writeback`` is set, a flag shows a
  correction and neither shows a detection. The address comes from the beat 1 event, or from
  beat 0 when beat 1 is clean.
- In the next cycle the request is compared with the four queue entries and with the line in
  flight when it is not idle. A match drops it without a count. Otherwise it is pushed when the
  queue has room or is popped in the same cycle, and dropped with a pulse of ``o_scrub_drop``
  when it is full.
- The queue is a four-entry shift register with its head in entry 0.

The paths from the inputs are short: a 2-bit status compare per word and an OR into the next
state, and one 28-bit address compare for host writes and for demand requests.

Assertions
~~~~~~~~~~

Per subchannel the unit asserts that an offer to the read queue is held with its address until
taken, that scrub beats arrive only in read and in beat order, that an event that comes with a
scrub beat has kind ``RD_SCRUB`` and one with a host beat kind ``RD_HOST``, that a write-back
is never taken in a cycle with a host write to its line, that the demand queue stays packed
from entry 0, and that a request is never both queued and dropped.

Unit test
~~~~~~~~~

``cml_mc_scrub_tb`` checks the unit against its own model of the scrub rules, with small
stand-ins for the read queue, the write queue and the DFI beat stream. The read queue takes a
push after a random wait and never in a host push cycle, and the scrub data comes back after a
random delay. The write queue takes a write-back at random, never while a host write is offered.
Each subchannel's beat stream carries scrub reads and host reads with random word statuses
(clean, corrected, detected, poison, corrected on the marked device), two beats per read with
gaps of up to two cycles between them. Patrol lines use rows below 0x8000 and host lines rows
from 0x8000 up, so the model tells a patrol offer from a demand offer by its address.

Every cycle the model checks:

- the order of patrol offers across both subchannels, and their timing: never without a due
  time or an owed start in the model's backlog (due times every interval from the enable, at
  most 15 owed), and at most two cycles after the later of the due time, or the previous start
  when a start is owed, and two cycles after the previous line of the subchannel was finished,
- that a demand offer is the head of the model's queue,
- that a write-back is offered exactly from the cycle after the second beat of a corrected line
  with no detected word until it is taken or cancelled, and that it carries the line's address,
  data, every strobe and the poison flags of the words that decoded as poison,
- the cancel rules, with the push cycle and the write-back offer cycles included,
- every count pulse in the cycle after its event.

The directed tests are:

- Patrol of 5 lines at an interval of 40 for three passes, and of 4 lines from index 0x0FFFE
  at an interval of 25, which crosses a bank and a row. Every pass after the first must take the
  period 2 × N × interval within 20 cycles, and all passes must end within the periods plus
  40 cycles of the enable.
- Patrol of 5 lines at an interval of 40 with scrub reads that take up to 120 cycles, longer
  than the two intervals between starts of a subchannel. Eight passes must end within the
  periods plus 280 cycles, so late starts must not add up.
- One patrol line of each kind on both subchannels: clean, corrected, corrected and detected,
  corrected and poison, poison alone. Only the corrected lines are written back, and at least
  one write-back carries poison.
- A corrected demand line with a host write to it before the push (written back), in the push
  cycle, during the read, in the first and in a later write-back offer cycle (all cancelled),
  a look-up hit at the push (cancelled), and a host write to another line during the offer
  (written back).
- Seven demand requests while the first line is held in its push, plus a repeat, a correction
  on the marked device and a line with a detected word. Five requests enter the queue (the
  first passes through into the push), two are dropped with pulses, and the rest ask for
  nothing.
- Reset with lines in flight, then with an interval of 0 a patrol offer in the first cycle after
  reset.

Random phases of 20,000, 20,000 and 10,000 cycles then mix patrol at intervals of 60, 2 and 20
with demand requests, host writes (30% of them to the line in flight), look-up hits and
backpressure on both sides.

.. list-table::
   :header-rows: 1

   * - Seed
     - Cycles
     - Patrol lines
     - Passes
     - Write-backs
     - Cancels
     - Demand lines
     - Dropped
     - Result
   * - 1
     - 53,019
     - 1,924
     - 81
     - 197
     - 690
     - 1,032
     - 12
     - PASS
   * - 2
     - 52,926
     - 1,995
     - 83
     - 182
     - 691
     - 1,019
     - 10
     - PASS

Registers unit
--------------

``cml_mc_csr`` decodes APB with no wait states. ``o_pready`` is ``i_rst_n``, the read data is a
multiplexer of the register flops, and a write takes effect at the end of its access cycle.
PSLVERR is raised for an unmapped offset, for a software command that its slot refuses, for a
mark of a device above 9 and for a back-off RFM count other than 1, 2 or 4. Every configuration
field drives ``o_cfg`` straight from its flop, and the channel comes from the strap. The error
logs, the counts and the automatic mark decision sit in ``cml_mc_csr_log``, which decodes its own
offsets and returns read data and a hit flag to the main read multiplexer.

Map check
~~~~~~~~~

A write to any mask register restarts a small state machine. In its first cycle it takes the
lowest set bit of every mask as a one-hot vector (``mask & -mask``) and flags the map bad when a
mask is zero, a base bit lies above PA[36], two base bits are equal, or a mask ANDed with the set
of all base bits is not exactly its own base bit. The last test is the identity check of the
base-bit sub-matrix. The walk then takes one line bit of PA[36:6] a cycle and gives the next
pick to every bit that is no base bit, so the check ends 32 cycles after the last mask write.
``map_pick`` resets to the picks of the reset masks, which a constant function computes, so
normal mode needs no check after reset. While the check runs the map counts as not usable.

Normal mode
~~~~~~~~~~~

``cfg.normal_mode`` is a flop set from ``CTRL.normal`` AND NOT ``MAP_STATUS.bad`` AND NOT
``MAP_STATUS.busy`` AND both ``i_init_complete`` bits, so it follows every term one cycle late.
A mask write or a loss of DFI init takes the controller out of normal mode without a write to
``CTRL``.

Logs and counts
~~~~~~~~~~~~~~~

Every event input is registered once before it is used: both ``i_ecc_event`` beats and the
fifteen scheduler and scrub pulses. This keeps the 32-bit saturating adders off the DFI
unit's decode path, and it is why a read sees an event two cycles after it is reported.

In the cycle after the stage, the eight words are classed as corrected, detected or poison.
Three popcounts of eight bits give the increments of the three word counts, and for each of
the twenty devices a popcount of at most four words gives its increment. A priority pick over
word index 4 *s* + *w* finds the first word of each log class, so subchannel 0 goes before
subchannel 1 and word 0 before word 3. A log loads when it is empty or freed by a write in the
same cycle, which is how an event in the cycle before a freeing write is kept.

Each count adds its increment to zero instead of its old value when it is written, and
saturates by testing the adder's carry out. The counts are plain flops: 3 x 32 bits for the
words, 20 x 16 bits per device and 15 x 32 bits for the scheduler and scrub pulses.

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycle
     - Work
   * - Event register
     - *n*
     - ``i_ecc_event`` and the pulses are registered
   * - Logs and counts
     - *n* + 1
     - Classes, popcounts, first-word picks, saturating adds
   * - Mark decision
     - *n* + 2
     - Twenty 16-bit compares against ``MARK_THRESHOLD``, lowest device per subchannel
   * - Mark visible
     - *n* + 3
     - ``MARK[s]``, ``o_cfg.mark_valid`` and ``IRQ_STATUS.mark``

Device marks
~~~~~~~~~~~~

``MARK[s]`` lives in the main register block, because software writes it and ``o_cfg`` reads
it. The log unit compares the registered device counts with the threshold each cycle and
offers one device per subchannel while ``auto_mark`` is set and the subchannel has no mark. The
main block takes the offer unless a software write to the same mark lands in that cycle, and
sets ``IRQ_STATUS.mark`` only for an offer it takes. Because the compare works on levels, a
device whose count still meets the threshold is marked again as soon as software clears the
mark.

Software commands and interrupts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each subchannel has one slot register with a valid bit that drives ``o_sw_cmd_valid``. A write
to ``SW_CMD`` loads the addressed slot when it is free and the command code is known, and
``i_sw_cmd_done`` clears it. The 3-bit command code of the register is translated to
``dram_cmd_e`` when the slot is loaded. MRR data is kept per subchannel with a valid bit that
the next accepted MRR clears. ``IRQ_STATUS`` bits are set by ``i_sw_cmd_done``, by a check
that ends bad, by a log that loads, by a mark that is taken and by the registered scrub pass
pulse, and a set wins over a clear in the same cycle. ``o_irq`` is the OR of the status
bits ANDed with their enables.

Assertions
~~~~~~~~~~

The register unit asserts that ``i_sw_cmd_done`` comes only for a loaded slot, that normal mode
is never on with a bad map or in a cycle after a running check, that ``map_pick`` changes only
while a check runs, that a check of a good map fills all 23 picks, and that PSLVERR is raised
only in an access phase. It also asserts that a stored mark names a device below 10 and that
``abo_rfms`` holds 1, 2 or 4. The log unit asserts that a valid log holds its word until it is
freed, that the corrected count stays at its maximum once there, that a device count never
wraps, that no mark is offered to a marked subchannel and that a log takes the lowest word.

Unit test
~~~~~~~~~

``cml_mc_csr_tb`` keeps its own table of offsets, reset words and writable bits, written from
the register table. It reads every one of the 1,024 word offsets after reset, writes every
unmapped offset, writes random words with random byte offsets to every read-write register and
compares both the read-back and ``o_cfg`` field by field. For the map check it generates random
one-to-one maps, maps with one fault of each kind and fully random masks, and compares
``MAP_STATUS.bad``, the interrupt and every ``map_pick`` against its own computation. It also
runs each term of the normal-mode rule on its own, every software command code in both slots
with the busy refusal, MRR data, each interrupt source against each enable with a set and a
clear in one cycle, and a reset with busy slots and a running check followed by an access in
the first cycle after it.

For the logs and counts the testbench runs its own cycle model of the register description.
The model samples the event inputs and the APB writes at every clock edge, frees and clears
before it adds the events of the cycle before, and decides the automatic mark from the counts
and marks it held one cycle earlier. Every log, count, mark and interrupt bit is compared with
it after these tests:

- both subchannels and several words of one beat in one cycle, with the first word checked by
  hand as well as by the model;
- a freeing or clearing write with an event one cycle before its access cycle, in the same
  cycle and after it, for both logs and each kind of count;
- the automatic mark at random thresholds, with ``o_cfg.mark_valid`` and ``o_irq`` sampled in
  each of the three cycles after the deciding event, a mark cleared over a full count and a
  software mark written in the cycle of an automatic one;
- each new interrupt source with its enable on and off;
- 60 rounds of random events and pulses on both subchannels with random clears, frees and mark
  writes running over them;
- 16,400 cycles of four corrected words on one device of each subchannel, which saturates
  ``DEVICE_CE_COUNT`` and marks at a threshold of 0xFFFF.

The 32-bit counts cannot saturate through the ports in a unit test, because the fastest of
them needs 2^29 cycles. Their saturation is not tested.

.. list-table::
   :header-rows: 1

   * - Seed
     - Register checks
     - Automatic marks in the random rounds
     - Result
   * - 1
     - 13,436
     - 57
     - pass
   * - 2
     - 13,395
     - 63
     - pass

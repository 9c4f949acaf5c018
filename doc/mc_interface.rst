DDR5 memory controller interface specification
==============================================

The controller drives one DDR5 channel of two independent subchannels. Each subchannel is one
rank of ten x4 devices: eight carry 32 data bits and two carry 8 check bits. The controller
answers the slices' line fills and write-backs on two AXI4 slave ports, one per subchannel, and
drives two DFI 5.0 interfaces at a 1:4 frequency ratio. It runs on one 400 MHz clock. The
built speed is DDR5-3200 (1,600 MHz DRAM clock), so one controller cycle is four DRAM clocks
(nCK) and one BL16 burst of one 64-byte line takes two controller cycles on its subchannel.

We keep every DRAM timing parameter in a register field in DRAM clocks. DDR5-3200 is the lowest
DDR5 speed bin, so every other bin at 1:4 would need a faster controller clock, which is not a
target of this block. The reset values are those of DDR5-3200 with CL, tRCD and tRP of 26 nCK.

The controller does not support self refresh, power-down, write CRC, command-address parity or
its retry, more than one rank per subchannel or same-bank refresh.

Ports
-----

All ports are synchronous to ``i_clk``. Vectors indexed by subchannel have index 0 for
subchannel 0. AXI ports follow AXI4 with the signals listed; the others are not present.

.. list-table::
   :header-rows: 1
   :widths: 26 6 12 56

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_clk``
     - in
     - 1
     - 400 MHz clock.
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low.
   * - ``i_channel``
     - in
     - 2
     - Channel strap. Bank-ID bits [7:6] of every accepted request must equal it. It must be
       stable while ``i_rst_n`` is high.
   * - ``i_s_aw*``: ``valid``, ``ready``, ``id``, ``addr``, ``len``, ``size``, ``burst``
     - in/out
     - 1, 1, 9, 46, 8, 3, 2 per port
     - Write address, one port per subchannel (``[1:0]``).
   * - ``i_s_w*``: ``valid``, ``ready``, ``data``, ``strb``, ``last``, ``user``
     - in/out
     - 1, 1, 256, 32, 1, 4 per port
     - Write data. WUSER bit k poisons 64-bit word k of the beat.
   * - ``o_s_b*``: ``valid``, ``ready``, ``id``, ``resp``
     - out/in
     - 1, 1, 9, 2 per port
     - Write response.
   * - ``i_s_ar*``: ``valid``, ``ready``, ``id``, ``addr``, ``len``, ``size``, ``burst``
     - in/out
     - 1, 1, 9, 46, 8, 3, 2 per port
     - Read address.
   * - ``o_s_r*``: ``valid``, ``ready``, ``id``, ``data``, ``resp``, ``last``, ``user``
     - out/in
     - 1, 1, 9, 256, 2, 1, 4 per port
     - Read data. RUSER bit k marks 64-bit word k of the beat as poisoned.
   * - ``i_psel``, ``i_penable``, ``i_pwrite``, ``i_paddr``, ``i_pwdata``
     - in
     - 1, 1, 1, 12, 32
     - APB requester side.
   * - ``o_prdata``, ``o_pready``, ``o_pslverr``
     - out
     - 32, 1, 1
     - APB completer side. ``o_pready`` is high in every access phase (no wait states).
   * - ``o_dfi_reset_n``
     - out
     - 1 per subchannel
     - DFI ``dfi_reset_n``, from the DFI control register.
   * - ``o_dfi_address``, ``o_dfi_cs_n``
     - out
     - 4 x 14, 4 per subchannel
     - DFI ``dfi_address_pN`` and ``dfi_cs_pN`` (active low) of phases 0 to 3.
   * - ``o_dfi_wrdata_en``, ``o_dfi_wrdata``
     - out
     - 4, 4 x 80 per subchannel
     - DFI ``dfi_wrdata_en_pN`` and ``dfi_wrdata_pN``. Each phase carries two DRAM beats.
   * - ``o_dfi_rddata_en``
     - out
     - 4 per subchannel
     - DFI ``dfi_rddata_en_pN``.
   * - ``i_dfi_rddata``, ``i_dfi_rddata_valid``
     - in
     - 4 x 80, 4 per subchannel
     - DFI ``dfi_rddata_wN`` and ``dfi_rddata_valid_wN``.
   * - ``o_dfi_init_start``, ``i_dfi_init_complete``
     - out, in
     - 1, 1 per subchannel
     - DFI init handshake, driven from the DFI control register.
   * - ``o_dfi_ctrlupd_req``, ``i_dfi_ctrlupd_ack``
     - out, in
     - 1, 1 per subchannel
     - DFI controller update (see Updates). ``i_dfi_ctrlupd_ack`` is ignored.
   * - ``i_dfi_phyupd_req``, ``i_dfi_phyupd_type``, ``o_dfi_phyupd_ack``
     - in, in, out
     - 1, 2, 1 per subchannel
     - DFI PHY update (see Updates). ``i_dfi_phyupd_type`` is ignored.
   * - ``i_dfi_alert_n``
     - in
     - 4 per subchannel
     - DFI ``dfi_alert_n_aN``, the PRAC alert (see Alert).
   * - ``o_clear_valid``, ``o_clear_bank``
     - out
     - 1, 6
     - Bank clear to the slices, in the slice's clear format: {subchannel, bank group, bank}.
   * - ``o_irq``
     - out
     - 1
     - Interrupt, high while an enabled interrupt status bit is set.

Reset and modes
---------------

While ``i_rst_n`` is low every ready output is low, ``o_s_bvalid`` and ``o_s_rvalid`` are low,
no DFI command is driven (every ``o_dfi_cs_n`` high) and ``o_dfi_reset_n`` is low. The whole
controller is one reset domain. A reset in traffic drops every queued request without a
response, so the masters must be reset with it. The PHY and the DRAM must be reset and
initialized again with it. ``o_dfi_reset_n`` is low during reset, so DRAM contents are lost.
Read data phases that arrive while no read is outstanding are dropped.

After reset the controller is in init mode. Host requests are not accepted (AWREADY and ARREADY
stay low, and WREADY is high only for the remaining beats of a write whose AW was accepted in
normal mode). Software brings the DRAM up through the registers:

1. Set ``dfi_reset_n`` in ``DFI_CTRL`` and then ``init_start``. Wait for ``init_complete`` of
   both subchannels in ``STATUS``.
2. Issue the DRAM's mode register writes, ZQ calibration (MPC) and any other commands through
   the software command interface. The scheduler enforces their timing.
3. Set ``normal`` in ``CTRL``. Normal mode starts when the address map is good and DFI init is
   complete on both subchannels, and it is shown in ``STATUS``.

Software commands stay available in normal mode and issue between host commands. Clearing
``normal`` stops new host requests from being accepted. Requests already accepted complete,
and refresh goes on once normal mode has been entered. A refresh owed at the postponement
limit and a read past its age limit go before a software command.

Software must not clear ``DFI_CTRL.dfi_reset_n`` or ``init_start`` in normal mode, write a mask
while a request is outstanding, set ``DRAIN.high`` above 48 or below ``DRAIN.low``, or issue a
software REFab while four refreshes have already been pulled in. The controller does not guard
against these.

Address map
-----------

Each request is decoded with the slice's bank hash. Bank-ID bit b is the parity of PA[39:6]
under the 34-bit hash mask b (``MAP_MASK`` registers, mask bit j selects PA[6+j]). The reset
masks are the slice's: mask b selects PA[17+b] and PA[25+b].

.. list-table::
   :header-rows: 1

   * - Bank-ID bits
     - Meaning
   * - [7:6]
     - Channel. Must equal ``i_channel``.
   * - [5]
     - Subchannel. Must equal the port's subchannel.
   * - [4:2]
     - Bank group BG[2:0].
   * - [1:0]
     - Bank BA[1:0].

The base bit of a mask is its lowest set bit. The 23 bits of PA[36:6] that are the base bit of
no mask give, counted from the bottom, the BL16 start column C[10:4] (7 bits) and then the row
R[15:0]. C[3:0] of every read and write is zero. With the reset masks the base bits are
PA[24:17], so the column is PA[12:6] and the row is {PA[36:25], PA[16:13]}.

The map is one-to-one when every mask is nonzero, no two masks have the same base bit, every
base bit lies in PA[36:6], and no mask contains another mask's base bit. Otherwise
``MAP_STATUS.bad`` is set and normal mode cannot start (a mask write in normal mode that makes
the map bad leaves normal mode). Software must change masks only while no request is queued.

PA[45:37] must be zero, which gives 128 GiB over four channels.

Requests
--------

Supported requests
~~~~~~~~~~~~~~~~~~

These are the slice's shapes. A request is supported when all of these hold:

- AxSIZE is 5 (32 bytes per beat).
- AxBURST is INCR or WRAP.
- AxLEN is 0 or 1.
- A WRAP burst has AxLEN 1 and a 32-byte aligned address (PA[4:0] zero).
- An INCR burst with AxLEN 1 starts in beat 0 (PA[5] zero).

.. list-table::
   :header-rows: 1

   * - Burst
     - PA[5]
     - Beat order (line halves)
   * - INCR, AxLEN 0
     - 0 or 1
     - PA[5] only
   * - INCR, AxLEN 1
     - 0
     - 0, then 1
   * - WRAP, AxLEN 1
     - 0
     - 0, then 1
   * - WRAP, AxLEN 1
     - 1
     - 1, then 0

A read returns whole 32-byte beats. A write changes only the strobed bytes. A write with no
strobe set is accepted and changes nothing in memory, but like a partial write it can take a
write queue entry, read the line and write it back unchanged, and then cause a bank clear.

Errors
~~~~~~

The checks are applied in this order, and the first that fails decides the response:

1. PA[45:37] is not zero: SLVERR.
2. Bank-ID bits [7:6] differ from ``i_channel`` or bit [5] differs from the port's subchannel:
   DECERR.
3. The shape is not supported: SLVERR.

A read that fails returns AxLEN + 1 beats, each with the error response, zero data, RUSER zero
and RLAST on the last. A write that fails takes all of its W beats up to WLAST and then gets
one B with the error. Neither touches DRAM, the queues or a bank clear, and both keep their
place in the order of their ID.

Ordering
~~~~~~~~

- R bursts of one port are returned in the order in which their reads issued, and never
  interleave. Reads of one ID are issued in AR order, so their R bursts come back in AR order.
  Across IDs the order is free.
- B responses of one port are returned in AW order.
- A write is accepted into the write queue, and its B is sent, before it reaches DRAM. A read
  whose AR handshake comes after the B handshake of a write to the same line returns that
  write's data. A read and a write to one line that are both outstanding may meet in either
  order, and the read then returns the line either wholly before or wholly after the write.
- A read enters the read queue in the cycle after its AR handshake. ARREADY is low while the
  read queue of the port's subchannel could not take the read in that cycle.
- The write queue look-up of a read, when the read enters the read queue, is its point of order
  against writes. It sees every write accepted before it. A read served from an entry returns
  the entry as it is when it is copied, which can include writes accepted after the read's AR.
- Two reads of one line that are outstanding at the same time may see concurrent writes in
  different orders, even when they have the same ID.
- Writes to one line reach DRAM in AW order.
- AWREADY and WREADY can wait for R to drain the return buffer, because a full write queue
  needs writes to issue. A master must not hold RREADY low until it gets a B or an AW
  handshake.

Write queue and forwarding
~~~~~~~~~~~~~~~~~~~~~~~~~~

A write that finds an entry of its line not yet issued to DRAM merges into it under its
strobes. A read of a line that has an entry in the write queue is served from the newest entry
of the line, whether its WR command has issued or not, and never reads DRAM. A read marked to
copy an entry holds the entry until it has copied the data, even after the entry's WR command
has issued.

A write whose strobes do not cover the whole line first reads the line from DRAM, merges the
old bytes under its byte mask and is then written as a whole burst, with its check symbols
computed anew. Reads of such an entry wait for the merge. A 64-bit word read for the merge that
is poisoned or uncorrectable stays poisoned unless the strobes merged into the entry by the
time the read data returns cover all eight of its bytes, or a write that merges later covers
all eight by itself.

Poison
~~~~~~

A 64-bit word written with WUSER poison is stored with the poison pattern in its check symbols
(see Chipkill code), and a read of it returns RUSER set for that word with OKAY. A word that
the decoder finds uncorrectable is returned the same way. A word with a corrected error is
returned corrected with RUSER clear and OKAY.

Bank clears
~~~~~~~~~~~

The write queue counts the writes not yet issued to each bank. When a WR or WRA command leaves
no such write for its bank, the controller sends one clear {subchannel, bank group, bank} on
``o_clear_valid`` and ``o_clear_bank``. The two subchannels' clears are merged into one clear
a cycle, each one or two cycles after the cycle that carries the first clock of its WR or WRA
on the DFI. A write that merges into a queued entry adds no clear.

DFI
---

Phases and commands
~~~~~~~~~~~~~~~~~~~

Controller cycle n carries DRAM clocks 4n to 4n+3 on phases 0 to 3. The controller issues at
most one command per subchannel per cycle. A one-clock command (PRE, PREab, REFab, RFMab,
RFMsb, MPC, NOP) drives ``dfi_cs_n`` low and its CA word in its phase. A two-clock command
(ACT, RD, RDA, WR, WRA, MRW, MRR) drives ``dfi_cs_n`` low and its first CA word in its phase,
and ``dfi_cs_n`` high and its second CA word in the next phase. A two-clock command in phase 3
therefore ends in phase 0 of the next cycle, and no command starts there. A phase without a
command has ``dfi_cs_n`` high and every CA bit high.

Command encoding
~~~~~~~~~~~~~~~~

The CA words follow the command truth table of the DDR5 SDRAM standard (JEDEC JESD79-5,
section 4.1, "Command truth table"). Bits marked V there are driven high. The chip ID bits are
zero, because the controller drives one rank. They are CID[2:0] on CA[13:11] of a first clock,
CID3 on CA5 of a one-clock bank command and CID3 on CA13 of a second clock. ``R`` is the row,
``C`` the column, ``BG`` and ``BA`` the bank group and bank, ``MRA`` the mode register address
and ``OP`` the operand.

.. list-table::
   :header-rows: 1

   * - Command
     - First clock CA[4:0] (CA0 first)
     - First clock, other bits
     - Second clock
   * - ACT
     - 0, 0, R0, R1, R2 (CA2 to CA5 = R[3:0])
     - CA[7:6] = BA, CA[10:8] = BG, CA[13:11] = 0
     - CA[12:0] = R[16:4] (R16 = 0), CA13 = 0
   * - RD, RDA
     - 1, 0, 1, 1, 1
     - CA5 = 1 (BL16), CA[7:6] = BA, CA[10:8] = BG, CA[13:11] = 0
     - CA[8:0] = C[10:2], CA9 = 1, CA10 = AP, CA[12:11] = 1, CA13 = 0
   * - WR, WRA
     - 1, 0, 1, 1, 0
     - as RD
     - as RD, CA11 = 1 (not partial)
   * - MRW
     - 1, 0, 1, 0, 0
     - CA[12:5] = MRA, CA13 = 1
     - CA[7:0] = OP, CA10 = 0, CA13 = 0, other bits 1
   * - MRR
     - 1, 0, 1, 0, 1
     - CA[12:5] = MRA, CA13 = 1
     - CA[10:0] = 0, CA[12:11] = 1, CA13 = 0
   * - PRE (one bank)
     - 1, 1, 0, 1, 1
     - CA5 = 0, CA[7:6] = BA, CA[10:8] = BG, CA[13:11] = 0
     -
   * - PREab
     - 1, 1, 0, 1, 0
     - CA5 = 0, CA10 = 0, CA[13:11] = 0, other bits 1
     -
   * - REFab
     - 1, 1, 0, 0, 1
     - CA5 = 0, CA9 = 1, CA10 = 0, CA[13:11] = 0, other bits 1
     -
   * - RFMab
     - 1, 1, 0, 0, 1
     - CA5 = 0, CA9 = 0, CA10 = 0, CA[13:11] = 0, other bits 1
     -
   * - RFMsb
     - 1, 1, 0, 0, 1
     - CA5 = 0, CA9 = 0, CA10 = 1, CA[7:6] = BA, CA[13:11] = 0, other bits 1
     -
   * - MPC
     - 1, 1, 1, 1, 0
     - CA[12:5] = OP, CA13 = 1
     -
   * - NOP
     - 1, 1, 1, 1, 1
     - every bit 1
     -

AP is CA10 of the second clock of a read or write: 0 closes the bank after the access (RDA,
WRA), 1 keeps it open.

Write data
~~~~~~~~~~

The 16 beats of a write burst are driven with ``dfi_wrdata_en`` high on the eight phases that
start ``t_phy_wrlat`` DRAM clocks after the first clock of the WR or WRA command. A phase
carries beat 2k in bits [39:0] and beat 2k+1 in bits [79:40]. The controller supports
``t_phy_wrlat`` from 16 to 36. A value outside that range places write data wrongly.

Read data
~~~~~~~~~

A RD, RDA or MRR command raises ``dfi_rddata_en`` on the eight phases that start
``t_rddata_en`` DRAM clocks after its first clock. The PHY returns the 16 beats in command
order on ``dfi_rddata_wN`` with ``dfi_rddata_valid_wN``, two beats per valid phase in the
same layout as write data, after its own read latency. Valid phases of one burst may be spread
over any number of cycles and may start at any phase. The controller does not depend on the
PHY read latency, but the read targets assume the one in Performance. An MRR returns the mode
register value in DQ[7:0] of its first beat, as the PHY presents it. The controller reads one
value per subchannel and does not read the devices' mode registers one by one.

Init handshake
~~~~~~~~~~~~~~

``o_dfi_init_start`` follows ``DFI_CTRL.init_start`` one cycle later, and ``STATUS`` shows
``i_dfi_init_complete`` one cycle later. ``o_dfi_reset_n`` also follows ``DFI_CTRL.dfi_reset_n``
one cycle later, except that it falls only once every read already on the DFI has returned its
data. Clearing ``DFI_CTRL.dfi_reset_n`` closes every bank, so requests still queued open their
rows again once it is set.

Updates
~~~~~~~

Each subchannel runs its own PHY and controller updates, one at a time. An update window
needs a quiet interface, so the DFI unit asks its scheduler for a grant. While the grant is
high every bank is closed and no command is issued. Commands issued before the grant still
complete, and the window opens only when the write data and read enables of every earlier
command have been driven and the PHY has returned the data of every earlier read. No data
phase and no command phase is driven while ``dfi_phyupd_ack`` or ``dfi_ctrlupd_req`` is high.

A PHY update runs as follows:

- The cycle after ``i_dfi_phyupd_req`` is first seen high, the unit requests the grant.
- Once the grant is high and the interface is quiet, ``o_dfi_phyupd_ack`` rises in the next
  cycle and stays high while ``i_dfi_phyupd_req`` is high.
- ``o_dfi_phyupd_ack`` falls in the cycle after the PHY drops its request, and the unit
  releases the grant at the same time. The scheduler issues again one cycle later.

``dfi_phyupd_type`` is ignored, so every type gets the same window. A request dropped by the
PHY before the acknowledge ends the handshake with no window. The acknowledge comes at most
2 + floor((D + 6) / 4) cycles after the first cycle of the grant, with D = max(``t_phy_wrlat``,
``t_rddata_en`` + L) in nCK and L the PHY read latency, when the PHY returns each burst's
valid phases back to back. That is 14 cycles at the latencies of Performance and 31 at the
largest of their ranges. The time from ``dfi_phyupd_req`` to ``dfi_phyupd_ack`` is one cycle
plus the scheduler's grant latency plus that drain, and the PHY's ``tphyupd_resp`` must cover
it.

A controller update runs while ``DFI_UPDATE.ctrlupd_enable`` is set:

- The unit counts cycles from the enable, or from the end of its last controller update. Once
  ``CTRLUPD_INTERVAL`` cycles have passed, the update is due.
- A due update waits for a refresh gap, a cycle in which a REFab or RFMab is still within its
  tRFC (``t_rfc`` or ``t_rfmab``). It then requests the grant.
- Once the grant is high and the interface is quiet, ``o_dfi_ctrlupd_req`` is high for
  ``ctrlupd_time`` cycles (one cycle if the field is 0), whatever ``i_dfi_ctrlupd_ack`` does.
  The PHY must finish its update in that time. The grant request drops with
  ``o_dfi_ctrlupd_req``, and the count starts again.

Clearing ``ctrlupd_enable`` cancels a due update that has not yet raised
``o_dfi_ctrlupd_req``. A PHY request that arrives while a controller update is due but has not
started goes first, and the controller update then waits for a refresh gap again. A PHY
request that arrives during ``o_dfi_ctrlupd_req`` waits for its end.

Alert
~~~~~

The controller takes ``dfi_alert_n`` as the PRAC back-off alert of the DDR5 devices. The alert
is seen in a cycle when any of the four phases of ``i_dfi_alert_n`` is low, and the scheduler
acts on it one cycle later (see the back-off rules under Refresh). With
``RFM_CTRL.prac_enable`` clear, ``dfi_alert_n`` is ignored, so a CA parity or CRC alert from a
device has no effect.

Data and device mapping
-----------------------

A DRAM beat is 40 bits: DQ[31:0] in bits [31:0] and CB[7:0] in bits [39:32]. Device d (0 to
9) drives bits [4d+3:4d] of every beat, so devices 8 and 9 carry the check bits. The 64-byte
line goes out as eight 64-bit words in DRAM beat pairs: word w (bytes 8w to 8w+7 of the line)
uses beats 2w and 2w+1. AXI beat 0 holds words 0 to 3 and AXI beat 1 holds words 4 to 7. Each
device carries one 8-bit symbol of each word: its low nibble in beat 2w and its high nibble in
beat 2w+1.

Chipkill code
-------------

Every 64-bit word is stored as one codeword of a Reed-Solomon code RS(10,8) over GF(2^8), so
an error confined to one device is corrected in every word of a burst, whatever its bit
pattern. The field is built on the primitive polynomial x^8 + x^4 + x^3 + x^2 + 1 (0x11D)
with alpha = 0x02. A codeword has ten 8-bit symbols c_0 to c_9. Symbol c_i for i = 0 to 7 is
byte i of the word (bits [8i+7:8i]), and c_8 and c_9 are the check symbols. Symbol c_d is
carried by device d, with bits [3:0] in beat 2w and bits [7:4] in beat 2w+1 (see Data and
device mapping), so bit b of c_d for b < 4 is beat bit 4d+b.

A codeword satisfies both parity checks, with sums and products in GF(2^8):

- S0 = c_0 + c_1 + ... + c_9 = 0
- S1 = c_0 + c_1 alpha + c_2 alpha^2 + ... + c_9 alpha^9 = 0

The encoder chooses c_8 and c_9 to meet them. With alpha^8 = 0x1D and alpha^9 = 0x3A this
gives c_8 as the sum of d_i (alpha^i + alpha^9) / (alpha^8 + alpha^9) over the eight data
bytes d_i, and c_9 as c_8 plus the sum of the data bytes. For example, the word
0x0000000000000001 has check symbols c_8 = 0x7F and c_9 = 0x7E, and the word
0x0123456789ABCDEF has c_8 = 0x7E and c_9 = 0x7E.

Decoding
~~~~~~~~

The decoder computes S0 and S1 of the ten symbols read. With no device marked in the
subchannel it gives each word one of four statuses.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Syndromes
     - Status
     - Word returned
   * - S0 = 0 and S1 = 0
     - clean
     - as read, RUSER clear
   * - S0 != 0 and S1 = S0 alpha^j for one j in 0 to 9
     - corrected, device j
     - symbol j replaced by c_j + S0 (no data change for j = 8 or 9), RUSER clear
   * - S0 = 0 and S1 = 0x51
     - poison
     - data bytes as read, RUSER set
   * - any other pair
     - detected
     - data bytes as read, RUSER set

Detected and poison words are both uncorrectable and are returned the same way. Only the error
logs tell them apart. Each decoded AXI beat that has a word with another status than clean is
reported to the logs with, per word, the status, the corrected device (zero unless the status
is corrected) and the syndromes {S1, S0}. Reads of every kind are decoded and reported, host,
read-modify-write and scrub reads alike. MRR data is not decoded.

Device marking
~~~~~~~~~~~~~~

When ``MARK[s]`` is valid with a device m from 0 to 9, every word read from subchannel s is
decoded with symbol m as an erasure. The decoder forms the residual R = S1 + S0 alpha^m, which
does not depend on the value read from device m, and decides as follows.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Residual
     - Status
     - Word returned
   * - R = 0 and S0 = 0
     - clean
     - as read, RUSER clear
   * - R = 0 and S0 != 0
     - corrected, device m
     - symbol m replaced by c_m + S0, RUSER clear
   * - R = 0x51
     - poison
     - symbol m replaced by c_m + S0, RUSER set
   * - any other value
     - detected
     - data bytes as read, RUSER set

A mark with a device number from 10 to 15 marks nothing. A beat is decoded under the mark that
holds in the cycle of its last valid read phase, so software should not rely on the outcome of
reads in flight while it changes a mark.

An error e_m on the marked device adds e_m to S0 and e_m alpha^m to S1, so it leaves R
unchanged. This gives the rules below, where e_j is a nonzero error on one other device j.

- Any error on device m alone is corrected.
- An error on m (of any value, or none) together with an error on one other device is never
  returned with RUSER clear. R = e_j (alpha^j + alpha^m), which is nonzero because alpha^j and
  alpha^m differ. The word is detected, except for the one value e_j = 0x51 / (alpha^j +
  alpha^m) of each device j, which gives R = 0x51 and is reported as poison. Over every m,
  every j other than m, all 256 values of e_m and all 255 values of e_j, that is 23,040 of
  5,875,200 patterns (1 in 255).
- A single-symbol error on a device other than m is therefore detected, not corrected, while
  the mark is set. The second check symbol is spent on the erasure.
- A poisoned word with any error on m stays poison, because R = 0x51.
- A poisoned word with an error on one device j other than m has R = 0x51 + e_j (alpha^j +
  alpha^m). For exactly one value of e_j per device, R = 0 and the word is returned as
  corrected on device m with RUSER clear, so the poison is lost. With an error on m as well it
  is then clean when e_m = e_j. Every other value is detected. Without an error on m this is 90
  of the 22,950 patterns over every m and j (1 in 255, 0.39%).
- Errors on two devices other than m are not always detected. For a given error on one of
  them, one value of the other gives R = 0 (corrected on device m) and one gives R = 0x51.

Poison
~~~~~~

A word written with WUSER poison is stored with the pattern p_8 = 0xFF, p_9 = 0xFF added to
its check symbols, that is, with both check symbols inverted. Its syndromes are S0 = 0 and
S1 = 0x51, which no single-symbol error gives, so with no other error the word decodes as
poison and is returned with RUSER set and its written data bytes.

With two check symbols no pattern survives every further error. When a poisoned word also has
an error in one symbol, exactly 9 of the 255 error values of that symbol make it decode as a
correction of another symbol, for each of the ten symbols. The word then comes back with
RUSER clear and one wrong symbol. That is 90 of the 2,550 single-symbol errors, or 3.53%.
Every other value keeps the word uncorrectable, with status detected because S0 is then
nonzero. When the device in error is marked, the poison is kept (see Device marking).

Errors beyond one device
~~~~~~~~~~~~~~~~~~~~~~~~

With no mark, take nonzero errors e_i and e_j on two symbols i and j. Then S0 = e_i + e_j and
S1 = e_i alpha^i + e_j alpha^j. For a fixed e_i, the ratio S1 / S0 takes every value except
alpha^i and alpha^j as e_j runs over the 254 values other than e_i. Exactly 8 values of e_j
therefore give S1 = S0 alpha^k for one of the 8 other positions k, and the word is returned as
a correction of symbol k with RUSER clear. The value e_j = e_i gives S0 = 0 and a nonzero S1,
so the word is never returned as clean. The miscorrection rate is 8 / 255 (3.14%) for every
pair of devices and every error on the first, and over all pairs of symbols it is 91,800 of
2,926,125 patterns. Of the rest, 45 patterns (e_i = e_j with e_i (alpha^i + alpha^j) = 0x51,
one per pair) have the poison syndrome and are reported as poison, and the others are
detected. Errors in three or more symbols can decode as any status.

A test of this rate injects independent random errors on two devices of an unmarked
subchannel and counts, among the words in which both devices are actually in error, those
returned with RUSER clear. That share must approach 8 / 255. A word in which one of the two
errors happens to be zero is a single-symbol error and is corrected, so it is left out of the
count.

Latency
~~~~~~~

The encoder adds one cycle to the write path, and its output is the DFI write data register.
The decoder adds two cycles to the read path, the first for the syndromes and the second for
the correction. Decoded data of an AXI beat reaches the return buffer two cycles after the
cycle that holds the last valid read phase of its four words.

Scrub
-----

Patrol scrub reads every line of a programmed range on both subchannels, one line every
``SCRUB_INTERVAL`` cycles, and writes a corrected line back through the write queue. A scrub
read has the lowest priority of all reads, so it never delays a host read.

Patrol order and period
~~~~~~~~~~~~~~~~~~~~~~~

A line index is {row[15:0], bank[4:0], column[6:0]}, the format of ``ECC_FIRST_CE_ADDR``.
With ``SCRUB_CTRL.scrub_enable`` set, the patrol visits index i on subchannel 0, then index i
on subchannel 1, then index i + 1, from ``SCRUB_FIRST`` up to and including ``SCRUB_LAST``.
After ``SCRUB_LAST`` on subchannel 1 it starts again at ``SCRUB_FIRST``, and a pass ends.

Starts fall due every ``SCRUB_INTERVAL`` cycles, the first one ``SCRUB_INTERVAL`` cycles
after ``scrub_enable`` is set. A start is made at its due time once the previous line of its
own subchannel is finished. A line is finished when its read data is back and its write-back,
if any, has been taken by the write queue or cancelled. A start that comes late does not move
the later due times: the next start is due one interval after the previous due time. Owed starts
are worked off by starting the next line as soon as its subchannel is free. With N lines in the
range, the time to visit every line on both subchannels is

  T = 2 × N × ``SCRUB_INTERVAL`` cycles, with N = ``SCRUB_LAST`` - ``SCRUB_FIRST`` + 1.

At the reset interval of 4096 cycles (10.24 µs) the whole 16 GiB of a subchannel (2^28 lines)
takes 2^29 × 4096 cycles, about 92 minutes.

At most 15 starts can be owed. A due time that falls while 15 are owed is dropped, and each
dropped due time adds one interval to T. This happens only when lines take longer than
2 × ``SCRUB_INTERVAL`` on average, for example when:

- the scrub read waits in the read queue, because it is picked only when no other read can be
  picked and never in write mode (host reads, drains, refresh, RFM and update windows hold it),
- the write queue never empties while no host read waits, because the scheduler then stays in
  write mode, so a steady stream of writes alone holds patrol back,
- the write-back waits, because the write queue takes it only in a cycle with no host write
  offered and with an entry free,
- demand write-backs occupy the subchannel when patrol starts fall due.

Clearing ``scrub_enable`` stops new starts. A line already started is finished, write-back
included. The next pass then starts again at ``SCRUB_FIRST``. Software must change
``SCRUB_FIRST`` and ``SCRUB_LAST`` only while ``scrub_enable`` is clear, and must keep
``SCRUB_FIRST`` at or below ``SCRUB_LAST``, otherwise only ``SCRUB_FIRST`` is visited. An
interval of 0 behaves like 1: a line starts as soon as its subchannel allows.

Visit gap
~~~~~~~~~

We call the delay of a visit the time from its due time to its scrub read on DFI. Two visits of
one line are 2 × N due times apart, so the gap between them is T plus the later delay minus
the earlier one, and it is at most T + D, with D the longest delay. No bound in cycles can be
given for D, because the scrub read has no age limit and waits for as long as host reads or
write mode hold it. Under light host read traffic, where the read queue empties between host
reads and no start is dropped, D is the time a line waits for the previous line of its
subchannel plus its own wait in the read queue and its read latency, and delays do not add up
from one start to the next.

Write-back
~~~~~~~~~~

Both beats of a scrub read are decoded like any read, and the line is then treated by the
status of its eight words.

.. list-table::
   :header-rows: 1

   * - Words of the line
     - Outcome
   * - all clean, or clean and poison
     - nothing is written
   * - at least one corrected, none detected
     - written back
   * - at least one detected
     - left as it is, and logged as an uncorrectable word

A write-back writes the whole line with every strobe set and the corrected data. A word that
decoded as poison is written with WUSER poison, so it is stored again with the poison pattern.
The write queue takes the write-back as a new entry, never merged into another, and treats it
as any host write from then on. It counts as a pending write of its bank, sends its bank clear
and serves later reads of the line by forwarding.

Cancel
~~~~~~

A host write and a scrub of the same line must leave the host's data. The write-back of a line
is cancelled, and nothing of it is written, when either of these holds:

- the write queue holds an entry of the line (issued or not, up to its release) in the cycle
  in which the scrub read enters the read queue,
- the write queue takes a host write to the line in the cycle in which the scrub read enters
  the read queue, or in any later cycle before it takes the write-back.

The write queue takes a write-back only in a cycle with no host write offered on its
subchannel, so a host write and a write-back are never taken in one cycle. A host write taken
before the scrub read enters the read queue is caught by the first rule while its entry is
held, and once the entry is released its data reaches DRAM ahead of the scrub read. A
cancelled write-back loses no correction that matters, because the host write replaces the
line. A partial host write replaces it too, through its own merge read, which corrects the line
on the way.

Demand write-back
~~~~~~~~~~~~~~~~~

With ``ECC_CTRL.demand_writeback`` set, a host read from DRAM asks for a write-back of its line
when, over both of its beats, at least one word is corrected on a device other than the marked
one (``MARK[s]``) and no word is detected. A read served from the write queue asks for nothing.
The request is judged in the cycle after the read's second beat and goes into a queue of four
lines per subchannel. A request for a line that is already queued, or that the scrub unit is
reading or writing back, is dropped without a count. A request that finds the queue full is
dropped and counted in ``SCRUB_DROP_COUNT[s]``.

Each queued line is scrubbed like a patrol line: it is read again through the scrub path, and
the outcome and cancel rules above apply to that new read. Each subchannel has one line in
flight at a time, patrol or demand. A due patrol start goes first, and a queued line starts
when its subchannel is free and no patrol start is due. Clearing ``demand_writeback`` stops new
requests, and the lines already queued are still scrubbed.

What software sees
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Register
     - Counts
   * - ``SCRUB_LINE_COUNT[s]``
     - patrol lines whose read data is back on subchannel *s*
   * - ``SCRUB_PASS_COUNT``
     - passes, one when the read of ``SCRUB_LAST`` on subchannel 1 is back, which also sets
       ``IRQ_STATUS.scrub_pass``
   * - ``SCRUB_WB_COUNT[s]``
     - write-backs taken by the write queue, patrol and demand
   * - ``SCRUB_CANCEL_COUNT[s]``
     - write-backs cancelled
   * - ``SCRUB_DROP_COUNT[s]``
     - demand requests dropped on a full queue

Every scrub read is decoded and reported like a host read with kind 2, so its corrected,
detected and poisoned words reach the error counts and logs. A line found by a host read and
then read again for its demand write-back is therefore counted twice. A reset of the controller
drops the line in flight and the demand queue.

DRAM timing
-----------

Every parameter below is a register field in DRAM clocks (nCK). The scheduler never breaks a
rule of this section, and the subchannel model of the testbench fails a test on any command
that does. The reset values are those of a DDR5-3200 device with CL, tRCD and tRP of 26 nCK
(16.25 ns), 16 Gb density and x4 width, at tCK = 0.625 ns.

We count every distance from the first CA clock of one command to the first CA clock of the
next. DRAM clock 4n + p is phase p of controller cycle n. A figure given in ns is divided by
tCK and rounded up, and a rule of the form max(nCK, ns) takes the larger of the two.

Parameters
~~~~~~~~~~

The sources are the JEDEC standard JESD79-5, DDR5 SDRAM: the DDR5-3200 table of the section
"Speed bins" for CL, tRCD, tRP, tRAS and tRC, the section "Refresh" for tRFC and tREFI, and
the timing parameter tables of the section "Electrical characteristics and AC timing" for the
rest. BL/2 is 8 nCK for BL16.

.. list-table::
   :header-rows: 1
   :widths: 11 13 36 26 8

   * - Parameter
     - Field
     - Meaning
     - Source figure
     - nCK
   * - CL
     - ``cl``
     - RD to the first read data (RL)
     - tAA 16.25 ns
     - 26
   * - CWL
     - ``cwl``
     - WR to the first write data (WL)
     - CL - 2
     - 24
   * - tRCD
     - ``t_rcd``
     - ACT to RD or WR, same bank
     - 16.25 ns
     - 26
   * - tRP
     - ``t_rp``
     - PRE to ACT, same bank, and any precharge to REFab
     - 16.25 ns
     - 26
   * - tRAS
     - ``t_ras``
     - ACT to PRE, same bank
     - 32 ns (51.2 nCK)
     - 52
   * - tRC
     - ``t_rc``
     - ACT to ACT, same bank
     - tRAS + tRP, 48.25 ns (77.2 nCK)
     - 78
   * - tRRD_S
     - ``t_rrd_s``
     - ACT to ACT, other bank group
     - 8 nCK
     - 8
   * - tRRD_L
     - ``t_rrd_l``
     - ACT to ACT, same bank group
     - max(8 nCK, 5 ns)
     - 8
   * - tFAW
     - ``t_faw``
     - Window that holds at most four ACTs
     - max(32 nCK, 20 ns), x4 (1 KB page)
     - 32
   * - tCCD_S
     - ``t_ccd_s``
     - RD to RD, other bank group
     - 8 nCK
     - 8
   * - tCCD_L
     - ``t_ccd_l``
     - RD to RD, same bank group
     - max(8 nCK, 5 ns)
     - 8
   * - tCCD_S_WR
     - ``t_ccd_s_wr``
     - WR to WR, other bank group
     - 8 nCK
     - 8
   * - tCCD_L_WR
     - ``t_ccd_l_wr``
     - WR to WR, same bank group
     - max(32 nCK, 20 ns)
     - 32
   * - tWTR_S
     - ``t_wtr_s``
     - End of write data to RD, other bank group
     - max(4 nCK, 2.5 ns)
     - 4
   * - tWTR_L
     - ``t_wtr_l``
     - End of write data to RD, same bank group
     - max(16 nCK, 10 ns)
     - 16
   * - tRTW
     - ``t_rtw``
     - RD to WR, any bank
     - CL - CWL + BL/2 + 2 nCK, plus the 2 nCK write preamble
     - 14
   * - tRTP
     - ``t_rtp``
     - RD to PRE, same bank
     - max(12 nCK, 7.5 ns)
     - 12
   * - tWR
     - ``t_wr``
     - End of write data to PRE, same bank
     - 30 ns
     - 48
   * - tRFC
     - ``t_rfc``
     - REFab to the next command
     - tRFC1, 295 ns for 16 Gb
     - 472
   * - tREFI
     - ``t_refi``
     - Average interval of REFab
     - 3.9 us
     - 6240
   * - tMRD
     - ``t_mrd``
     - MRW or MPC to the next command
     - max(14 nCK, 14 ns) (22.4 nCK)
     - 23
   * - tMRR
     - ``t_mrr``
     - MRR to the next command
     - max(14 nCK, 14 ns) (22.4 nCK)
     - 23
   * - tphy_wrlat
     - ``t_phy_wrlat``
     - WR to the first ``dfi_wrdata_en`` phase
     - CWL, for a PHY that adds no delay
     - 24
   * - trddata_en
     - ``t_rddata_en``
     - RD or MRR to the first ``dfi_rddata_en`` phase
     - CL, for a PHY that adds no delay
     - 26

The standard allows 16 nCK (tCCD_L_WR2) between same-group writes when the second write needs
no internal read-modify-write. We keep 32 nCK, which holds in every case.

``t_ras`` must be larger than ``t_rcd``, as it is in every speed bin. The scheduler does not
guard against other settings, under which two requests to different rows of one bank can keep
closing each other's row before its column command issues. ``t_refi`` must be at least
4 x (F + ceil(Q / 4) + 2) nCK, with F and Q as in Performance, "Bound on a read's wait" (1,072
nCK at the reset values). At or above it, a refresh at the postponement limit issues, and its
cost ends, before the next one falls due, so no more than four are owed.

Rules
~~~~~

The model checks the rules below on every command, with the values the testbench programs. The
figures in parentheses are those at the reset values.

Bank state:

- ACT goes only to a closed bank.
- RD, RDA, WR and WRA go only to an open bank. The command carries no row, so the access uses
  the row that the bank's last ACT opened, and a wrong row shows up as wrong data.
- PRE to a closed bank is legal and changes nothing, as in the DDR5 standard. PREab closes every
  open bank, and every open bank must meet its own PRE rules.
- REFab, RFMab, MRW, MRR and MPC go only with every bank closed and tRP after the last
  precharge of every bank. RFMsb goes only with its bank closed in every bank group.

Between commands:

- ACT to ACT: tRC same bank, tRRD_L same bank group, tRRD_S other bank group. A fifth ACT is at
  least tFAW after the first of the four ACTs before it.
- ACT to RD, RDA, WR or WRA of the same bank: tRCD. ACT to PRE of the same bank: tRAS.
- PRE or PREab to ACT of the same bank: tRP.
- RD to RD: tCCD_L same bank group, tCCD_S other. WR to WR: tCCD_L_WR same bank group,
  tCCD_S_WR other. RDA and WRA count as RD and WR.
- RD to WR, any bank: tRTW.
- WR to RD: CWL + BL/2 + tWTR_L same bank group (48), CWL + BL/2 + tWTR_S other (36).
- RD to PRE of the same bank: tRTP. WR to PRE of the same bank: CWL + BL/2 + tWR (80).
- RDA closes its bank at the later of RDA + tRTP and ACT + tRAS. WRA closes it at the later of
  WRA + CWL + BL/2 + tWR and ACT + tRAS. The next ACT of the bank needs tRP after that point
  and tRC after the last ACT (38 after RDA and 106 after WRA on a bank opened long enough).
- REFab to any command: tRFC. Only deselect (``dfi_cs_n`` high) may be driven in between.
- RFMab to any command: ``t_rfmab``. RFMsb to ACT of a bank it covers: ``t_rfmsb``, and no
  all-bank command while that window runs. RFMsb needs tRP after the last precharge of the
  banks it covers.
- MRW or MPC to any command: tMRD. MRR to any command: tMRR.
- With refresh management on, an ACT to a bank whose RAA has reached ``raammt`` is an error.
  With PRAC on, an ACT after cycle a + ``abo_window`` of an alert, before the back-off's last
  RFMab, is an error (a the first cycle of the alert).
- While ``dfi_phyupd_ack`` or ``dfi_ctrlupd_req`` is high no command is driven, and every bank
  is closed when either rises.

Command and address bus:

- No command is driven while ``dfi_reset_n`` is low or before ``dfi_init_complete`` is high.
- The second clock of a two-clock command has ``dfi_cs_n`` high. A low ``dfi_cs_n`` there is a
  command that starts on the second clock, and the model fails it.
- From ``dfi_init_complete`` on, a phase that carries no command clock has every CA bit high.
- Every command decodes to a row of the command encoding table, with chip ID zero. RD and WR
  select BL16 (CA5 of the first clock high) and C[3:2] zero, and WR is a full write (CA11 of
  the second clock high).

Refresh:

- The testbench starts the check at a time t0. From then on the owed count,
  floor((t - t0) / tREFI) less the REFab commands since t0, never exceeds four and never falls
  below minus four, so at most four REFab are postponed and at most four are pulled in. Software
  REFab commands count.

Data:

- ``dfi_wrdata_en`` is high on the eight phases of each WR or WRA given in Write data, and on
  no other phase.
- ``dfi_rddata_en`` is high on the eight phases of each RD, RDA or MRR given in Read data, and
  on no other phase.

The model holds each device's data as written, with its check bits, and knows nothing of the
code. A location that was never written reads as all zeros, which is a valid codeword because
the code is linear.

Refresh
-------

The controller owes one REFab every ``t_refi`` DRAM clocks. The refresh clock starts in the
first cycle in which normal mode and ``refresh_enable`` are both set, and then runs while
``refresh_enable`` is set and DFI init is complete, also after normal mode is left. If DFI
init is lost or ``DFI_CTRL.dfi_reset_n`` is cleared, it stops until normal mode starts again,
because the DRAM must then be initialized again. For each refresh the controller closes the
open banks with PREab and issues REFab, and no other command reaches the subchannel for
``t_rfc``. It may postpone up to four owed refreshes while reads wait, and catches up on them
when no read waits. With ``t_refi`` at or above its limit in DRAM timing, it never owes more
than four. A software REFab counts as a refresh. The testbench's refresh check starts in the
first cycle in which ``STATUS`` shows normal mode.

Refresh management
~~~~~~~~~~~~~~~~~~

Each subchannel keeps a rolling accumulated ACT count (RAA) per bank, saturating at 1023. An
ACT adds one to its bank. REFab takes ``raa_ref_dec`` from every bank, RFMab takes ``raaimt``
from every bank, and RFMsb takes ``raaimt`` from bank BA of every bank group, none below zero.
The counts start at zero when DFI init completes, and are held at zero while DFI init is not
complete or ``DFI_CTRL.dfi_reset_n`` is clear. With ``RFM_CTRL.rfm_enable`` set:

- A bank whose count is at least ``raaimt`` gets an RFM (RFMsb of its BA, or RFMab with
  ``rfm_all``) in a cycle in which the scheduler has no other command, provided the banks that
  the RFM needs are already closed.
- A bank whose count is at least ``raammt`` gets no ACT until an RFM has brought it lower. The
  scheduler then closes the banks the RFM needs and issues it ahead of software commands and
  other refreshes. Such an RFM counts in ``RFM_FORCED_COUNT`` whether or not an ACT waits for the
  bank.
- RFMab needs every bank closed and tRP passed, and no command may follow it for ``t_rfmab``.
  RFMsb needs bank BA of every bank group closed and tRP passed, and no ACT may reach those banks
  for ``t_rfmsb``. Other banks go on, and RFMsb counts toward neither tRRD nor tFAW.

Every RFM counts in ``RFM_COUNT``.

Alert back-off
~~~~~~~~~~~~~~

With ``prac_enable`` set, cycle a is the first cycle in which ``dfi_alert_n`` is low on any phase
after a cycle in which it was high on all four. The subchannel then behaves as follows:

- It holds every ACT, RD and WR from cycle a + 3, closes the banks with PREab and issues
  ``abo_rfms`` RFMab (a value of 0 counts as 1) ahead of every other command.
- It issues no ACT after cycle a + ``abo_window`` until the last of these RFMab has issued.
- It issues the last of them no later than cycle a + ``abo_window`` + H + U. H is the rest of
  any tRFC, tRFMab, tMRD or tMRR hold still running at the start of cycle a + 3, and U is the
  number of cycles of an update window after cycle a.

This holds when ``abo_window`` is at least 8 + ceil(X / 4) + (``abo_rfms`` - 1) x
(ceil(``t_rfmab`` / 4) + 1) cycles, with X = max(tRC, tRAS + tRP, CWL + 8 + tWR + tRP) in nCK.
At the reset values that is 8 + 27 = 35 cycles against 72. For two or four RFMab the window must
also hold the RFMab spacing, which ``t_rfmab`` at its reset value (118 cycles) does not fit in
8 bits of ``abo_window``, so such settings need a smaller ``t_rfmab``. An RFMab in cycle a + 1
is not counted toward the back-off. Each back-off counts once in ``BACKOFF_COUNT``.

A refresh at the postponement limit waits for the RFMab of a back-off. The refresh rule
therefore holds only while each alert starts at least ceil(``t_rfmab`` / 4) + 8 cycles after the
last RFMab of the back-off before it. Alerts that follow each other more closely can hold every
REFab out until a fifth refresh falls due.

Update grant
~~~~~~~~~~~~

When the DFI unit requests a window (see Updates), the scheduler holds every ACT, RD and WR
from the next cycle. If three or more refreshes are owed when the request rises, it issues one
REFab first (two at four owed), and it issues every back-off RFMab still owed. It closes the
banks with PREab and grants. While the grant is high no command is issued and every bank is
closed. The grant falls in the cycle after the request falls.

The grant comes at most G cycles after the first cycle of the request:

``G = 10 + A + ceil(W / 4) + (1 + A) x ceil(T / 4)``

with W = max(``t_rfc``, ``t_rfmab``, ``t_mrd``, ``t_mrr``, CWL + 8 + tWR + tRP, tRAS + tRP) and
T = max(``t_rfc``, ``t_rfmab``) in nCK, and A = ``abo_rfms`` with ``prac_enable`` set (0 otherwise).
At the reset values G = 10 + 118 + 118 = 246 cycles, and with the drain of 14 cycles the
acknowledge comes at most 261 cycles after the request, below the reset ``phyupd_resp`` (512).
With PRAC on and one RFMab per back-off G is 365 cycles and the acknowledge bound 380 cycles.
The controller does not read ``phyupd_resp``. It records the PHY's figure, and software must
check that the PHY's tphyupd_resp covers the bound.

Refreshes keep falling due during a window, and at most two are owed when it opens (three if a
tick came during the wait). A window shorter than ``t_refi`` therefore keeps the refresh rule.
A back-off that starts during a window waits for its end, as the deadline above allows.

Registers
---------

Registers are 32 bits wide at word-aligned offsets, and ``i_paddr[1:0]`` is ignored. Every
access completes in its first access cycle. Reserved bits read zero and ignore writes. A read
or write of an offset that is not in the map gets ``o_pslverr``, reads zero and changes
nothing. A write to a read-only register is ignored without an error. Every field takes its
reset value while ``i_rst_n`` is low.

Access types: RW read and write, RO read only, WO write only (reads zero), W1C write 1 to
clear, WC cleared by a write of any value. Where a W1C bit is set by the hardware and cleared by
software in the same cycle, it stays set. A write that a register refuses gets ``o_pslverr``
and changes nothing.

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 24 60

   * - Offset
     - Name
     - Contents
   * - 0x000
     - ``ID``
     - Block identity and channel strap
   * - 0x004
     - ``CTRL``
     - Normal mode request, refresh and page policy
   * - 0x008
     - ``STATUS``
     - Normal mode and DFI init state
   * - 0x00C
     - ``DFI_CTRL``
     - DFI reset and init start
   * - 0x010
     - ``IRQ_STATUS``
     - Interrupt status
   * - 0x014
     - ``IRQ_ENABLE``
     - Interrupt enable
   * - 0x018
     - ``DRAIN``
     - Write drain watermarks
   * - 0x01C
     - ``AGE_LIMIT``
     - Read age limit
   * - 0x020
     - ``SW_CMD``
     - Software command
   * - 0x024
     - ``SW_STATUS``
     - Software command slots
   * - 0x028 + 4 x *s*
     - ``MRR_DATA[s]``, *s* = 0 to 1
     - Mode register read data of subchannel *s*
   * - 0x030
     - ``MAP_STATUS``
     - Address map check
   * - 0x040
     - ``TIMING0``
     - CL, CWL, tRCD, tRP
   * - 0x044
     - ``TIMING1``
     - tRAS, tRC, tRRD_S, tRRD_L
   * - 0x048
     - ``TIMING2``
     - tFAW, tCCD_S, tCCD_L, tCCD_S_WR
   * - 0x04C
     - ``TIMING3``
     - tCCD_L_WR, tWTR_S, tWTR_L, tRTW
   * - 0x050
     - ``TIMING4``
     - tRTP, tWR, tMRD, tMRR
   * - 0x054
     - ``TIMING5``
     - PHY write latency and read enable delay
   * - 0x058
     - ``REFRESH``
     - tREFI and tRFC
   * - 0x080 + 8 x *n*
     - ``MAP_MASK_LO[n]``, *n* = 0 to 7
     - Hash mask *n*, bits [31:0]
   * - 0x084 + 8 x *n*
     - ``MAP_MASK_HI[n]``, *n* = 0 to 7
     - Hash mask *n*, bits [33:32]
   * - 0x100
     - ``ECC_CTRL``
     - Automatic device marking and demand write-back
   * - 0x104
     - ``MARK_THRESHOLD``
     - Corrected count at which a device is marked
   * - 0x108 + 4 x *s*
     - ``MARK[s]``, *s* = 0 to 1
     - Device mark of subchannel *s*
   * - 0x110
     - ``ECC_FIRST_CE_ADDR``
     - Line of the first corrected word
   * - 0x114
     - ``ECC_FIRST_CE_INFO``
     - Valid bit and origin of the first corrected word
   * - 0x118
     - ``ECC_FIRST_CE_SYND``
     - Syndromes of the first corrected word
   * - 0x120
     - ``ECC_FIRST_UE_ADDR``
     - Line of the first uncorrectable word
   * - 0x124
     - ``ECC_FIRST_UE_INFO``
     - Valid bit and origin of the first uncorrectable word
   * - 0x128
     - ``ECC_FIRST_UE_SYND``
     - Syndromes of the first uncorrectable word
   * - 0x130
     - ``ECC_CE_COUNT``
     - Corrected words
   * - 0x134
     - ``ECC_UE_COUNT``
     - Detected uncorrectable words
   * - 0x138
     - ``ECC_POISON_COUNT``
     - Poisoned words read
   * - 0x140 + 4 x (10 *s* + *d*)
     - ``DEVICE_CE_COUNT[s][d]``, *s* = 0 to 1, *d* = 0 to 9
     - Corrected words of device *d* of subchannel *s*
   * - 0x190
     - ``RFM_CTRL``
     - Refresh management and PRAC back-off
   * - 0x194
     - ``RAA``
     - RAA thresholds and refresh decrement
   * - 0x198
     - ``ABO``
     - Back-off window
   * - 0x19C
     - ``TIMING_RFM``
     - tRFMab and tRFMsb
   * - 0x1A0 + 4 x *s*
     - ``RFM_COUNT[s]``, *s* = 0 to 1
     - RFM commands issued on subchannel *s*
   * - 0x1A8 + 4 x *s*
     - ``RFM_FORCED_COUNT[s]``, *s* = 0 to 1
     - Forced RFM commands of subchannel *s*
   * - 0x1B0 + 4 x *s*
     - ``BACKOFF_COUNT[s]``, *s* = 0 to 1
     - Alert back-offs of subchannel *s*
   * - 0x1C0
     - ``DFI_UPDATE``
     - Controller update enable and length
   * - 0x1C4
     - ``CTRLUPD_INTERVAL``
     - Cycles between controller updates
   * - 0x1C8
     - ``PHYUPD_RESP``
     - PHY update response time
   * - 0x1D0
     - ``SCRUB_CTRL``
     - Patrol scrub enable
   * - 0x1D4
     - ``SCRUB_FIRST``
     - First line of the patrol range
   * - 0x1D8
     - ``SCRUB_LAST``
     - Last line of the patrol range
   * - 0x1DC
     - ``SCRUB_INTERVAL``
     - Cycles between patrol line starts
   * - 0x1E0
     - ``SCRUB_PASS_COUNT``
     - Patrol passes completed
   * - 0x1E4 + 4 x *s*
     - ``SCRUB_WB_COUNT[s]``, *s* = 0 to 1
     - Scrub write-backs of subchannel *s*
   * - 0x1EC + 4 x *s*
     - ``SCRUB_CANCEL_COUNT[s]``, *s* = 0 to 1
     - Cancelled scrub write-backs of subchannel *s*
   * - 0x1F4 + 4 x *s*
     - ``SCRUB_DROP_COUNT[s]``, *s* = 0 to 1
     - Dropped demand write-back requests of subchannel *s*
   * - 0x200 + 4 x *s*
     - ``SCRUB_LINE_COUNT[s]``, *s* = 0 to 1
     - Patrol line reads completed on subchannel *s*

Every other offset is unmapped.

Fields
~~~~~~

All timing fields are in DRAM clocks (nCK) and reset to the DDR5-3200 values of the timing
table.

.. list-table::
   :header-rows: 1
   :widths: 16 9 16 7 12 40

   * - Register
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - ``ID``
     - [31:16]
     - ``part``
     - RO
     - 0x4D43
     - Block code.
   * -
     - [15:12]
     - ``major``
     - RO
     - 1
     - Major version.
   * -
     - [11:8]
     - ``minor``
     - RO
     - 0
     - Minor version.
   * -
     - [1:0]
     - ``channel``
     - RO
     - ``i_channel``
     - The channel strap.
   * - ``CTRL``
     - [0]
     - ``normal``
     - RW
     - 0
     - Request for normal mode (see ``STATUS.normal``). 0 keeps or returns the controller to
       init mode.
   * -
     - [1]
     - ``refresh_enable``
     - RW
     - 1
     - Periodic REFab every ``t_refi`` in normal mode.
   * -
     - [2]
     - ``adaptive_page``
     - RW
     - 1
     - 1 closes a row with RDA or WRA when no other queued request hits it. 0 keeps rows open
       until a conflict or refresh closes them.
   * - ``STATUS``
     - [0]
     - ``normal``
     - RO
     - 0
     - Normal mode: host requests are accepted and scheduled.
   * -
     - [5:4]
     - ``init_complete``
     - RO
     - 0
     - Bit *s* is ``i_dfi_init_complete`` of subchannel *s*, one cycle late.
   * - ``DFI_CTRL``
     - [0]
     - ``dfi_reset_n``
     - RW
     - 0
     - Drives ``o_dfi_reset_n`` of both subchannels.
   * -
     - [1]
     - ``init_start``
     - RW
     - 0
     - Drives ``o_dfi_init_start`` of both subchannels, one cycle late.
   * - ``IRQ_STATUS``
     - [1:0]
     - ``sw_done``
     - W1C
     - 0
     - Bit *s* is set when the software command of subchannel *s* has issued.
   * -
     - [2]
     - ``map_error``
     - W1C
     - 0
     - Set when an address map check ends with the map bad.
   * -
     - [3]
     - ``ce``
     - W1C
     - 0
     - Set when ``ECC_FIRST_CE_INFO`` logs a word.
   * -
     - [4]
     - ``ue``
     - W1C
     - 0
     - Set when ``ECC_FIRST_UE_INFO`` logs a word.
   * -
     - [5]
     - ``mark``
     - W1C
     - 0
     - Set when a device is marked automatically.
   * -
     - [6]
     - ``scrub_pass``
     - W1C
     - 0
     - Set when a patrol scrub pass ends.
   * - ``IRQ_ENABLE``
     - [6:0]
     - as ``IRQ_STATUS``
     - RW
     - 0
     - Enables the matching status bit onto ``o_irq``.
   * - ``DRAIN``
     - [5:0]
     - ``high``
     - RW
     - 40
     - Write queue occupancy at which a drain starts.
   * -
     - [13:8]
     - ``low``
     - RW
     - 8
     - Occupancy at which a drain ends. Must be below ``high``.
   * - ``AGE_LIMIT``
     - [11:0]
     - ``limit``
     - RW
     - 512
     - Age in controller cycles at which a waiting read goes before row hits and ends a drain.
       A read is at its limit from cycle AGE_LIMIT + 2 after its AR handshake.
   * - ``SW_CMD``
     - [7:0]
     - ``op``
     - WO
     - 0
     - MRW operand or MPC opcode.
   * -
     - [15:8]
     - ``mr_addr``
     - WO
     - 0
     - Mode register address of MRW or MRR.
   * -
     - [18:16]
     - ``cmd``
     - WO
     - 0
     - 0 NOP, 1 MRW, 2 MRR, 3 MPC, 4 PREab, 5 REFab. 6 and 7 are refused.
   * -
     - [24]
     - ``subch``
     - WO
     - 0
     - Subchannel whose slot takes the command.
   * - ``SW_STATUS``
     - [1:0]
     - ``busy``
     - RO
     - 0
     - Bit *s*: the slot of subchannel *s* holds a command that has not issued.
   * - ``MRR_DATA[s]``
     - [7:0]
     - ``data``
     - RO
     - 0
     - Mode register value of the last MRR of subchannel *s* (DQ[7:0] of its first beat).
   * -
     - [31]
     - ``valid``
     - RO
     - 0
     - ``data`` holds the answer to the last MRR written for subchannel *s*.
   * - ``MAP_STATUS``
     - [0]
     - ``bad``
     - RO
     - 0
     - The hash masks do not give a one-to-one map (see Address map).
   * -
     - [1]
     - ``busy``
     - RO
     - 0
     - The map check runs.
   * - ``TIMING0``
     - [7:0]
     - ``cl``
     - RW
     - 26
     - CAS latency.
   * -
     - [15:8]
     - ``cwl``
     - RW
     - 24
     - CAS write latency.
   * -
     - [23:16]
     - ``t_rcd``
     - RW
     - 26
     - tRCD.
   * -
     - [31:24]
     - ``t_rp``
     - RW
     - 26
     - tRP.
   * - ``TIMING1``
     - [7:0]
     - ``t_ras``
     - RW
     - 52
     - tRAS.
   * -
     - [15:8]
     - ``t_rc``
     - RW
     - 78
     - tRC.
   * -
     - [23:16]
     - ``t_rrd_s``
     - RW
     - 8
     - tRRD_S.
   * -
     - [31:24]
     - ``t_rrd_l``
     - RW
     - 8
     - tRRD_L.
   * - ``TIMING2``
     - [7:0]
     - ``t_faw``
     - RW
     - 32
     - tFAW.
   * -
     - [15:8]
     - ``t_ccd_s``
     - RW
     - 8
     - tCCD_S.
   * -
     - [23:16]
     - ``t_ccd_l``
     - RW
     - 8
     - tCCD_L.
   * -
     - [31:24]
     - ``t_ccd_s_wr``
     - RW
     - 8
     - tCCD_S_WR.
   * - ``TIMING3``
     - [7:0]
     - ``t_ccd_l_wr``
     - RW
     - 32
     - tCCD_L_WR.
   * -
     - [15:8]
     - ``t_wtr_s``
     - RW
     - 4
     - tWTR_S.
   * -
     - [23:16]
     - ``t_wtr_l``
     - RW
     - 16
     - tWTR_L.
   * -
     - [31:24]
     - ``t_rtw``
     - RW
     - 14
     - Read to write, any bank.
   * - ``TIMING4``
     - [7:0]
     - ``t_rtp``
     - RW
     - 12
     - tRTP.
   * -
     - [15:8]
     - ``t_wr``
     - RW
     - 48
     - tWR.
   * -
     - [23:16]
     - ``t_mrd``
     - RW
     - 23
     - MRW or MPC to the next command.
   * -
     - [31:24]
     - ``t_mrr``
     - RW
     - 23
     - MRR to the next command.
   * - ``TIMING5``
     - [7:0]
     - ``t_phy_wrlat``
     - RW
     - 24
     - WR command to the first write data phase, 16 to 36.
   * -
     - [15:8]
     - ``t_rddata_en``
     - RW
     - 26
     - RD command to the first read enable phase, 4 to 48.
   * - ``REFRESH``
     - [15:0]
     - ``t_refi``
     - RW
     - 6240
     - tREFI.
   * -
     - [25:16]
     - ``t_rfc``
     - RW
     - 472
     - tRFC.
   * - ``MAP_MASK_LO[n]``
     - [31:0]
     - ``mask``
     - RW
     - see below
     - Mask bits [31:0], selecting PA[37:6].
   * - ``MAP_MASK_HI[n]``
     - [1:0]
     - ``mask``
     - RW
     - 0
     - Mask bits [33:32], selecting PA[39:38].
   * - ``ECC_CTRL``
     - [0]
     - ``auto_mark``
     - RW
     - 0
     - 1 marks a device automatically when its corrected count reaches ``MARK_THRESHOLD`` (see
       Device marks).
   * -
     - [1]
     - ``demand_writeback``
     - RW
     - 0
     - 1: a host read with a corrected word and no uncorrectable word has its line written back by
       the scrub unit.
   * - ``MARK_THRESHOLD``
     - [15:0]
     - ``threshold``
     - RW
     - 64
     - ``DEVICE_CE_COUNT`` value at which a device is marked automatically. 0 never marks.
   * - ``MARK[s]``
     - [3:0]
     - ``device``
     - RW
     - 0
     - Marked device, 0 to 9. A write of 10 to 15 is refused.
   * -
     - [31]
     - ``valid``
     - RW
     - 0
     - Device ``device`` of subchannel *s* is decoded as an erasure. Set by software or by the
       automatic mark.
   * - ``ECC_FIRST_CE_ADDR``
     - [27:0]
     - ``line``
     - RO
     - 0
     - Line of the logged word as {row[15:0], bank[4:0], col[6:0]}, the bank being {bank group,
       bank}.
   * - ``ECC_FIRST_CE_INFO``
     - [15:12]
     - ``device``
     - RO
     - 0
     - Device that the decoder corrected.
   * -
     - [19:18]
     - ``word``
     - RO
     - 0
     - 64-bit word of the beat, so the word of the line is 4 x ``beat`` + ``word``.
   * -
     - [20]
     - ``beat``
     - RO
     - 0
     - Half of the line that the beat carries (PA[5]).
   * -
     - [25:24]
     - ``kind``
     - RO
     - 0
     - Read that found the word: 0 host, 1 read-modify-write, 2 scrub.
   * -
     - [28]
     - ``subch``
     - RO
     - 0
     - Subchannel.
   * -
     - [31]
     - ``valid``
     - W1C
     - 0
     - A word is logged. Writing 1 frees the log for the next corrected word.
   * - ``ECC_FIRST_CE_SYND``
     - [7:0]
     - ``s0``
     - RO
     - 0
     - Syndrome S0 of the logged word.
   * -
     - [15:8]
     - ``s1``
     - RO
     - 0
     - Syndrome S1 of the logged word.
   * - ``ECC_FIRST_UE_ADDR``
     - [27:0]
     - ``line``
     - RO
     - 0
     - As ``ECC_FIRST_CE_ADDR``, for the first uncorrectable word.
   * - ``ECC_FIRST_UE_INFO``
     - [15:12]
     - ``device``
     - RO
     - 0
     - Device that the decoder reports, 0 for a detected error.
   * -
     - [19:18]
     - ``word``
     - RO
     - 0
     - As in ``ECC_FIRST_CE_INFO``.
   * -
     - [20]
     - ``beat``
     - RO
     - 0
     - As in ``ECC_FIRST_CE_INFO``.
   * -
     - [25:24]
     - ``kind``
     - RO
     - 0
     - As in ``ECC_FIRST_CE_INFO``.
   * -
     - [28]
     - ``subch``
     - RO
     - 0
     - Subchannel.
   * -
     - [30]
     - ``poison``
     - RO
     - 0
     - 1: the word carried the poison signature. 0: a detected error.
   * -
     - [31]
     - ``valid``
     - W1C
     - 0
     - A word is logged. Writing 1 frees the log for the next uncorrectable word.
   * - ``ECC_FIRST_UE_SYND``
     - [7:0]
     - ``s0``
     - RO
     - 0
     - Syndrome S0 of the logged word.
   * -
     - [15:8]
     - ``s1``
     - RO
     - 0
     - Syndrome S1 of the logged word.
   * - ``ECC_CE_COUNT``
     - [31:0]
     - ``count``
     - WC
     - 0
     - Corrected words read, saturating at 0xFFFFFFFF.
   * - ``ECC_UE_COUNT``
     - [31:0]
     - ``count``
     - WC
     - 0
     - Detected uncorrectable words read, saturating.
   * - ``ECC_POISON_COUNT``
     - [31:0]
     - ``count``
     - WC
     - 0
     - Words read with the poison signature, saturating.
   * - ``DEVICE_CE_COUNT[s][d]``
     - [15:0]
     - ``count``
     - WC
     - 0
     - Corrected words of device *d* of subchannel *s*, saturating at 0xFFFF.
   * - ``RFM_CTRL``
     - [0]
     - ``rfm_enable``
     - RW
     - 0
     - Refresh management: RFM at RAAIMT and no ACT at RAAMMT.
   * -
     - [1]
     - ``rfm_all``
     - RW
     - 0
     - 1 issues RFMab, 0 RFMsb.
   * -
     - [2]
     - ``prac_enable``
     - RW
     - 0
     - ``dfi_alert_n`` is the PRAC back-off alert. 0 ignores it.
   * -
     - [6:4]
     - ``abo_rfms``
     - RW
     - 1
     - RFMab commands that one back-off needs: 1, 2 or 4. A write of another value is refused.
   * - ``RAA``
     - [7:0]
     - ``raaimt``
     - RW
     - 32
     - RAAIMT in ACTs.
   * -
     - [17:8]
     - ``raammt``
     - RW
     - 96
     - RAAMMT in ACTs.
   * -
     - [31:24]
     - ``raa_ref_dec``
     - RW
     - 32
     - RAA decrement of every bank at a REFab.
   * - ``ABO``
     - [7:0]
     - ``abo_window``
     - RW
     - 72
     - Controller cycles from the first cycle with ``dfi_alert_n`` low to the deadline of the last
       back-off RFM (180 ns, tABO_ACT).
   * - ``TIMING_RFM``
     - [9:0]
     - ``t_rfmab``
     - RW
     - 472
     - RFMab to the next command (tRFMab).
   * -
     - [25:16]
     - ``t_rfmsb``
     - RW
     - 208
     - RFMsb to the next ACT of its banks (tRFMsb).
   * - ``RFM_COUNT[s]``
     - [31:0]
     - ``count``
     - WC
     - 0
     - RFMab and RFMsb commands issued, saturating.
   * - ``RFM_FORCED_COUNT[s]``
     - [31:0]
     - ``count``
     - WC
     - 0
     - RFM commands issued because an ACT waited for a bank at RAAMMT, saturating.
   * - ``BACKOFF_COUNT[s]``
     - [31:0]
     - ``count``
     - WC
     - 0
     - Alert back-offs, saturating.
   * - ``DFI_UPDATE``
     - [0]
     - ``ctrlupd_enable``
     - RW
     - 0
     - Controller-initiated DFI updates.
   * -
     - [15:8]
     - ``ctrlupd_time``
     - RW
     - 16
     - Cycles that ``dfi_ctrlupd_req`` stays high (tctrlupd_min).
   * - ``CTRLUPD_INTERVAL``
     - [19:0]
     - ``interval``
     - RW
     - 400000
     - Cycles between controller updates (1 ms).
   * - ``PHYUPD_RESP``
     - [9:0]
     - ``resp``
     - RW
     - 512
     - Cycles that the PHY allows from ``dfi_phyupd_req`` to ``dfi_phyupd_ack`` (tphyupd_resp).
   * - ``SCRUB_CTRL``
     - [0]
     - ``scrub_enable``
     - RW
     - 0
     - Patrol scrub.
   * - ``SCRUB_FIRST``
     - [27:0]
     - ``line``
     - RW
     - 0
     - First line of the patrol range, in the format of ``ECC_FIRST_CE_ADDR``.
   * - ``SCRUB_LAST``
     - [27:0]
     - ``line``
     - RW
     - 0
     - Last line of the patrol range, included.
   * - ``SCRUB_INTERVAL``
     - [23:0]
     - ``interval``
     - RW
     - 4096
     - Cycles between two patrol line starts.
   * - ``SCRUB_PASS_COUNT``
     - [31:0]
     - ``count``
     - WC
     - 0
     - Patrol passes completed, saturating.
   * - ``SCRUB_WB_COUNT[s]``
     - [31:0]
     - ``count``
     - WC
     - 0
     - Scrub write-backs accepted by the write queue, saturating.
   * - ``SCRUB_CANCEL_COUNT[s]``
     - [31:0]
     - ``count``
     - WC
     - 0
     - Scrub write-backs cancelled by a host write, saturating.
   * - ``SCRUB_DROP_COUNT[s]``
     - [31:0]
     - ``count``
     - WC
     - 0
     - Demand write-back requests dropped because their queue was full, saturating.
   * - ``SCRUB_LINE_COUNT[s]``
     - [31:0]
     - ``count``
     - WC
     - 0
     - Patrol line reads completed, saturating.

The reset words are:

.. list-table::
   :header-rows: 1

   * - Register
     - Reset word
   * - ``TIMING0``
     - 0x1A1A181A
   * - ``TIMING1``
     - 0x08084E34
   * - ``TIMING2``
     - 0x08080820
   * - ``TIMING3``
     - 0x0E100420
   * - ``TIMING4``
     - 0x1717300C
   * - ``TIMING5``
     - 0x00001A18
   * - ``REFRESH``
     - 0x01D81860
   * - ``DRAIN``
     - 0x00000828
   * - ``AGE_LIMIT``
     - 0x00000200
   * - ``CTRL``
     - 0x00000006
   * - ``MARK_THRESHOLD``
     - 0x00000040
   * - ``RFM_CTRL``
     - 0x00000010
   * - ``RAA``
     - 0x20006020
   * - ``ABO``
     - 0x00000048
   * - ``TIMING_RFM``
     - 0x00D001D8
   * - ``DFI_UPDATE``
     - 0x00001000
   * - ``CTRLUPD_INTERVAL``
     - 0x00061A80
   * - ``PHYUPD_RESP``
     - 0x00000200
   * - ``SCRUB_INTERVAL``
     - 0x00001000

The reset value of mask *n* has bits 11 + *n* and 19 + *n* set, as in the slice, so
``MAP_MASK_LO[n]`` resets to 0x00080800 shifted left by *n* (0x00080800, 0x00101000, up to
0x04040000) and ``MAP_MASK_HI[n]`` to zero.

Modes
~~~~~

Normal mode (``STATUS.normal``) is the AND of four terms: ``CTRL.normal`` is 1,
``MAP_STATUS.bad`` is 0, ``MAP_STATUS.busy`` is 0 and both bits of ``STATUS.init_complete``
are 1. It follows the AND one cycle later, in both directions. AWREADY and ARREADY of both
ports stay low while it is 0. WREADY stays low too, except for the remaining W beats of a write
whose AW was accepted, so that an accepted write always completes. The register fields
themselves take effect in the cycle after their write. Software must change timing fields, watermarks and masks only in init mode
with no request queued, because a request in flight is not decoded or timed again.

Address map check
~~~~~~~~~~~~~~~~~

Every write to a ``MAP_MASK_LO`` or ``MAP_MASK_HI`` register, with or without a change of
value, starts a check of all eight masks. ``MAP_STATUS.busy`` is 1 from the cycle after the
write until the check ends, at most 40 cycles after the last mask write. At its end
``MAP_STATUS.bad`` takes the result, and ``IRQ_STATUS.map_error`` is set if the map is bad.
The check and the column and row it derives are those of Address map.

Software commands
~~~~~~~~~~~~~~~~~

Each subchannel has one command slot. A write to ``SW_CMD`` loads the slot of subchannel
``subch`` with ``cmd``, ``mr_addr`` and ``op``, and ``SW_STATUS.busy`` of that slot is 1 from
the next cycle. The scheduler issues the command between host commands with its timing met
(MRW, MRR and MPC only with every bank closed, so software closes the banks with PREab
first). When it has issued, the slot becomes free and ``IRQ_STATUS.sw_done`` of the
subchannel is set. A command written while ``DFI_CTRL.dfi_reset_n`` is clear waits in its
slot, with ``SW_STATUS.busy`` set, until it is set again, except a NOP, which then completes
without reaching the DFI. A write to ``SW_CMD`` while the addressed slot is busy, or with
``cmd`` 6 or 7, gets ``o_pslverr`` and changes nothing.

Writing an MRR clears ``MRR_DATA[s].valid``. When the mode register value arrives, ``data``
takes it and ``valid`` is set. Software must wait for ``valid`` before the next MRR of the
same subchannel, because an earlier answer arriving after the write would be taken as the new
one.

Interrupt
~~~~~~~~~

``o_irq`` is high while any bit of ``IRQ_STATUS`` is set with the same bit of ``IRQ_ENABLE``.

Error logs and counters
~~~~~~~~~~~~~~~~~~~~~~~

Each DFI unit reports the decoder's outcome for every read beat it returns, four 64-bit words,
whether the read came from a host, a read-modify-write merge or scrub. The registers count every
word that is not clean and log the first word of each class.

.. list-table::
   :header-rows: 1

   * - Decoder status
     - Counted in
     - Logged in
   * - corrected
     - ``ECC_CE_COUNT``, and ``DEVICE_CE_COUNT[s][d]`` of the corrected device
     - ``ECC_FIRST_CE_*``
   * - detected
     - ``ECC_UE_COUNT``
     - ``ECC_FIRST_UE_*`` with ``poison`` 0
   * - poison signature
     - ``ECC_POISON_COUNT``
     - ``ECC_FIRST_UE_*`` with ``poison`` 1

A beat can add up to four to a count, and a cycle with beats on both subchannels up to eight.
Note that a poisoned word is counted each time it is read, so ``ECC_POISON_COUNT`` counts reads
and not stored words.

A log takes a word while its ``valid`` bit is 0 and then holds it. When several words of its
class arrive in one cycle, the log takes the first in this order: subchannel 0 before
subchannel 1, and within a beat word 0 before word 3. Setting ``valid`` also sets
``IRQ_STATUS.ce`` or ``IRQ_STATUS.ue``. Software frees a log by writing 1 to its ``valid`` bit.
The other fields keep their values until the next word is logged.

Every count saturates at its largest value and is cleared by a write of any value. The RFM,
back-off and scrub counts add one for each event pulse of their unit, and the scrub pass count
takes the one pass pulse of both subchannels.

All logs and counts see an event one cycle after it is reported. An event reported in cycle
*n* is seen by a read whose access cycle is *n* + 2 or later. A write in access cycle *c* that
frees a log or clears a count acts before the events reported in cycle *c* - 1, so those are
logged or counted after it, and no event is lost.

Device marks
~~~~~~~~~~~~

``MARK[s]`` names the device that the decoders of subchannel *s* treat as an erasure while
``valid`` is 1. Software may write it at any time, and it takes effect for the beats decoded
after the write.

With ``ECC_CTRL.auto_mark`` set, a nonzero ``MARK_THRESHOLD`` and ``MARK[s].valid`` clear, a
device *d* whose ``DEVICE_CE_COUNT[s][d]`` is at least ``MARK_THRESHOLD`` is marked:
``MARK[s]`` becomes valid with device *d*, and ``IRQ_STATUS.mark`` is set. When several
devices of a subchannel qualify in one cycle, the lowest device number is marked. For an event
in cycle *n* that takes a count to the threshold, the mark and the interrupt bit are seen by a
read whose access cycle is *n* + 3 or later. A software write to ``MARK[s]`` in the cycle of an
automatic mark wins, and the interrupt bit is not set.

The rule is checked every cycle, so a device whose count already meets the threshold is marked
as soon as ``auto_mark`` is set or the mark is cleared. To remove an automatic mark for good,
software clears the device's count or ``auto_mark`` before it clears ``MARK[s].valid``.
Corrected words of the marked device go on counting.

Performance
-----------

PHY latencies
~~~~~~~~~~~~~

The controller does not depend on the PHY's latencies, but the figures below assume these.

.. list-table::
   :header-rows: 1

   * - Latency
     - Assumed
     - Range
   * - ``t_phy_wrlat``, WR command to the first write data phase
     - 24 nCK (CWL)
     - 16 to 36 nCK
   * - ``t_rddata_en``, RD command to the first read enable phase
     - 26 nCK (CL)
     - 4 to 48 nCK
   * - PHY read latency, first read enable phase to the first valid read data phase
     - 16 nCK (4 cycles)
     - up to 64 nCK (16 cycles)

The return buffer of sixteen lines per subchannel covers a read from its command to its last
R beat at the largest PHY read latency of the range, so that a stream of reads still finds a
free line.

Targets
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
   * - Idle read of a closed bank, AR handshake to the ACT on DFI
     - at most 3 cycles
   * - Idle read, last valid read data phase on DFI to the first R beat
     - at most 3 cycles
   * - R busy, one port, row-hit streaming reads, no R backpressure, default refresh
     - at least 85% of cycles
   * - R busy, one port, random 64-byte reads over the 32 banks of its subchannel
     - at least 70% of cycles
   * - DRAM data buses busy, random 2:1 read-to-write mix on both ports
     - at least 60% of cycles
   * - Clock
     - 400 MHz at the slow corner of ASAP7

Bound on a read's wait
~~~~~~~~~~~~~~~~~~~~~~

While R accepts every beat, the DFI accepts every command, the PHY returns each burst's valid
phases back to back within the PHY latencies of the ranges above, and software issues no
command, a read completes (its last R beat handshake) within B cycles of its AR handshake:

``B = AGE_LIMIT + 34 x ceil(Y / 4) + S + n x F + L + E``

Y, C and Q and the timing fields are in DRAM clocks (nCK). B, S, F, L and E are in controller
cycles, ceil(... / 4) turns DRAM clocks into cycles, and 4 x B is B in DRAM clocks. The
terms are these:

- C = max(``t_ccd_s``, ``t_ccd_l``).
- Y = max(``t_rc``, ``t_ras`` + ``t_rp``, ``t_rcd`` + C + ``t_rtp`` + ``t_rp``, 12) +
  max(``t_rrd_s``, ``t_rrd_l``, ``t_faw``) + 4 is one row cycle of a bank. It runs from an
  ACT, through the RD of one read and the precharge, to the next ACT of the bank, with the RD
  and the next ACT each held back once by commands to other banks. The 12 is the three cycles
  that an ACT, a RD and a PRE of one bank take at one command a cycle.
- S = ceil(max(Y, ``cwl`` + 8 + ``t_wr`` + ``t_rp``) / 4) + 3 is the start of service. It
  covers the command that holds the read's bank when the read reaches its age limit.
- F = ceil((``t_rfc`` + Y) / 4) + 1 is the cost of one refresh. It covers the row cycle of an
  ACT whose read the refresh overtakes, the precharge, REFab and ``t_rfc``.
- n is the number of refreshes that can fall into the wait. Start at n = 2 and raise n by one
  until n >= 2 + floor(4 x B / ``t_refi``) holds, with B computed with that n. The condition on
  ``t_refi`` below makes 4 x F smaller than ``t_refi``, so this ends.
- L = 226 covers what comes after the command of the read, or of the merge read it is served
  from.
- E is the number of R beats of error bursts issued ahead of the read, at most 15 x 256, and
  zero on a port that sends only supported shapes.

The bound needs

``t_refi >= 4 x (F + ceil(Q / 4) + 2)``, with Q = max(``t_rc``, ``t_ras`` + ``t_rp``,
``t_rtp`` + ``t_rp``, ``cwl`` + 8 + ``t_wr`` + ``t_rp``, ``t_rfc``),

so that a refresh at the postponement limit issues, and its cost ends, before the next one
falls due. With the reset values Y is 114 nCK, S is 32 cycles, F is 148 cycles and n is 3, and
the bound is 512 + 986 + 32 + 444 + 226 = 2,200 cycles. The condition then asks for ``t_refi``
of at least 1,072 nCK, about a third of the 3,120 nCK of ``t_refi`` above 85 C.

The read queue of a subchannel holds 30 host reads, the merge read of the write queue (the
kept entry) and the scrub read. The terms come from these rules:

- A read enters the read queue in the cycle after its AR handshake (see Ordering), and its age
  counts from there. It is at its age limit from cycle AGE_LIMIT + 2 after its AR handshake,
  and a drain ends in the next cycle.
- A read at the age limit ends a write drain and goes before row hits. No younger request gets
  a column command to its bank until it has been served. A read that waits for an earlier read
  of its ID holds back no column command until that read has issued.
- When the read reaches the age limit, its bank can still be held by a WR issued in the cycle
  before the drain ends (``cwl`` + 8 + ``t_wr`` + ``t_rp`` until its next ACT) or by an ACT of
  another row (one row cycle). The term S covers that and the cycles until the drain ends.
- Reads at the age limit are served oldest first. At most 31 reads can go ahead of the read
  (29 host reads, the kept entry and the scrub read), and each costs at most one row cycle Y
  of one bank. Younger reads and the scrub read may use other banks meanwhile. Their ACTs can
  hold back an older read's ACT by ``t_rrd_s``, ``t_rrd_l`` or ``t_faw`` and one cycle, and
  their RDs its RD by ``t_ccd_s`` or ``t_ccd_l``, which Y includes.
- A read served from a partial write waits for that entry's merge read. The write queue
  requests merge reads one at a time. Entries that a forwarded read waits for go first, ordered
  by the oldest such read of each, and the other entries follow, oldest first. While a
  forwarded read at the age limit waits, the merge read in the kept entry counts as at the age
  limit and goes ahead of every read younger than the forwarded read. In that time no read
  younger than the forwarded read, and no scrub read, gets a command to the bank of the next
  merge read. That is the merge read requested from the write queue and not yet in the kept
  entry, or else the one the write queue will request next.
- At the end of the cycle in which the read enters the read queue, at most two merge reads are
  committed ahead of its own: one in the kept entry, which counts as one of the 31 reads ahead,
  and one requested from the write queue. Each merge read requested later and ahead of the
  read's own is the one that a different older forwarded read waits for, and a forwarded read
  needs no row cycle of its own. The requested merge read and the read's own therefore add at
  most two row cycles. The 34 row cycles are the 31 reads ahead, the read itself, and these
  two.
- While a read waits in the queue, every REFab after the first that falls into its wait
  (the first may have issued before the AR handshake) issues at the postponement limit. The
  refresh clock adds one owed refresh every ``t_refi``, and under the condition on ``t_refi``
  a refresh at the limit issues before the next tick, so no more than four are owed and at most
  2 + floor(4 x B / ``t_refi``) refreshes fall into the wait.
- The term L holds these parts, at the largest PHY latencies of the ranges (``t_rddata_en``
  48 nCK and a PHY read latency of 64 nCK):

  - 33 cycles from the scheduler's command to the last decoded beat of the read or of its
    merge read.
  - 13 cycles for a merge read's landing and its line write behind at most three other line
    writes, until the entry's data is ready to copy. A forwarded read at its age limit is
    picked in that cycle.
  - 86 cycles for the return buffer ahead of the read. At most sixteen lines are ahead of it,
    each served by a copy of at most five cycles of the write data port or by DRAM data
    already on its way, and the read's own copy takes six cycles to its last R beat.
  - 94 cycles in which a DRAM beat or an R beat holds the half of the return buffer that a
    copy needs. These are the two R beats of each of the sixteen lines ahead and the two DRAM
    beats of each of at most 31 lines written in that time.

With refresh management, PRAC or updates enabled, each event below that starts during the wait
adds its term to the bound, with W, T and G as in Update grant:

.. list-table::
   :header-rows: 1

   * - Event
     - Cycles added
     - How often it can come
   * - RFM (at RAAIMT or forced)
     - ceil(W / 4) + ceil(T / 4) + 2
     - once per ``raaimt`` ACTs to a bank
   * - Alert back-off
     - ceil(W / 4) + ``abo_rfms`` x (ceil(``t_rfmab`` / 4) + 1) + 2
     - once per alert of the DRAM
   * - Update window
     - G plus the length of the window
     - as the PHY requests, and once per ``ctrlupd_interval`` for controller updates

With the features off (their reset state) no such event occurs and the bound above holds as it
stands.

Write responses are bounded by the write queue. B is sent when a write enters the queue.
AWREADY is low while the queue has no free entry, while the data buffer is busy with earlier
merges and while a write to a line with a waiting forwarded read is held. A full queue is in
write mode except while a read is past its age limit, so entries keep being freed.

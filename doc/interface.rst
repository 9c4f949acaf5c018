Canmore-LLC slice interface
===========================

The slice is a write-back, write-allocate, 16-way cache with 64-byte lines. It sits between
one AXI4 slave port from the home nodes and one AXI4 master port to the memory controllers.
APB gives access to its registers, a bank-hint sideband exchanges DDR5 bank IDs with the
other slices and the memory controllers, and one interrupt output reports errors and the end
of maintenance operations. Everything runs on one clock (``i_clk``, 400 MHz) with one
synchronous active-low reset (``i_rst_n``).

We write the reference model and the top-level tests from this document alone. Where the
document leaves an order or a choice free, it says so, and the model must accept every
outcome that the freedom allows.

Builds
------

Both builds come from the same RTL. The layout build is selected with the define
``CML_LAYOUT_BUILD``.

.. list-table::
   :header-rows: 1

   * - Item
     - Full build
     - Layout build
   * - Capacity
     - 2 MiB
     - 256 KiB
   * - Sets (``SETS``) x ways
     - 2048 x 16
     - 256 x 16
   * - Set index (default ``INDEX_LSB`` of 6)
     - PA[16:6]
     - PA[13:6]
   * - Tag
     - the other 29 line-address bits
     - the other 32 line-address bits

A physical address (PA) has 46 bits. The line address is PA[45:6] and a beat is one half of a
line, selected by PA[5]. The set index is the ``SET_W`` address bits from PA[``INDEX_LSB``]
upward, with ``SET_W`` 11 or 8 and ``INDEX_LSB`` a build define (``CML_INDEX_LSB``, 6 unless
set). The tag holds every line-address bit outside the index, so the index position changes
only which lines share a set.

Ports
-----

Every port belongs to the ``i_clk`` domain. Inputs are sampled at the rising edge and outputs
change after it. Names follow AXI4 and APB3, with an ``i_`` or ``o_`` prefix for the
direction and ``s_`` or ``m_`` for the slave or master port.

Clock, reset and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 8 8 64

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``i_clk``
     - in
     - 1
     - Slice clock.
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low. See Reset and initialization.
   * - ``o_irq``
     - out
     - 1
     - Level interrupt, high while any enabled interrupt status bit is set.

AXI4 slave port
~~~~~~~~~~~~~~~

The slave port has 46-bit addresses, 256-bit data and 8-bit IDs. There are no user, QoS or
region signals, and AXI4 W beats carry no ID.

.. list-table::
   :header-rows: 1
   :widths: 20 8 8 64

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``i_s_awvalid``, ``o_s_awready``
     - in, out
     - 1
     - AW handshake.
   * - ``i_s_awid``
     - in
     - 8
     - Write ID.
   * - ``i_s_awaddr``
     - in
     - 46
     - Write start address.
   * - ``i_s_awlen``
     - in
     - 8
     - Beats minus one. 0 or 1 is supported.
   * - ``i_s_awsize``
     - in
     - 3
     - Bytes per beat. Only 5 (32 bytes) is supported.
   * - ``i_s_awburst``
     - in
     - 2
     - INCR (1) or WRAP (2) is supported.
   * - ``i_s_awlock``
     - in
     - 1
     - Ignored. An exclusive write is served as a normal write and answered OKAY.
   * - ``i_s_awcache``, ``i_s_awprot``
     - in
     - 4, 3
     - Ignored.
   * - ``i_s_wvalid``, ``o_s_wready``
     - in, out
     - 1
     - W handshake. W beats may come before, with or after their AW.
   * - ``i_s_wdata``
     - in
     - 256
     - Write data of one beat.
   * - ``i_s_wstrb``
     - in
     - 32
     - Byte strobes. Only strobed bytes are written.
   * - ``i_s_wlast``
     - in
     - 1
     - Last beat of the burst.
   * - ``o_s_bvalid``, ``i_s_bready``
     - out, in
     - 1
     - B handshake.
   * - ``o_s_bid``
     - out
     - 8
     - AWID of the answered write.
   * - ``o_s_bresp``
     - out
     - 2
     - OKAY for a supported write, SLVERR for an unsupported one.
   * - ``i_s_arvalid``, ``o_s_arready``
     - in, out
     - 1
     - AR handshake.
   * - ``i_s_arid``
     - in
     - 8
     - Read ID.
   * - ``i_s_araddr``, ``i_s_arlen``, ``i_s_arsize``, ``i_s_arburst``
     - in
     - 46, 8, 3, 2
     - As for AW.
   * - ``i_s_arlock``, ``i_s_arcache``, ``i_s_arprot``
     - in
     - 1, 4, 3
     - Ignored, as for AW.
   * - ``o_s_rvalid``, ``i_s_rready``
     - out, in
     - 1
     - R handshake.
   * - ``o_s_rid``
     - out
     - 8
     - ARID of the answered read.
   * - ``o_s_rdata``
     - out
     - 256
     - The whole 32-byte beat of the line, whatever the low address bits.
   * - ``o_s_rresp``
     - out
     - 2
     - Per beat: OKAY, or SLVERR (see Read responses).
   * - ``o_s_rlast``
     - out
     - 1
     - Last beat of the burst.

AXI4 master port
~~~~~~~~~~~~~~~~

The master port carries line fills on AR and R and write-backs on AW, W and B. IDs are 5 bits
wide. The port has no lock, cache, protection, QoS or region signals, and the integration
ties the controller's inputs for them to a normal, non-secure data access. The user bits carry
poison, one bit per 64-bit word: bit *i* covers data bits 64\ *i* + 63 to 64\ *i*.

.. list-table::
   :header-rows: 1
   :widths: 20 8 8 64

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``o_m_arvalid``, ``i_m_arready``
     - out, in
     - 1
     - AR handshake.
   * - ``o_m_arid``
     - out
     - 5
     - Miss tracker index, 0 to 31.
   * - ``o_m_araddr``
     - out
     - 46
     - Line base address (PA[5:0] zero), or the address of beat 1 (PA[5] 1, PA[4:0] zero) for
       a WRAP burst.
   * - ``o_m_arlen``, ``o_m_arsize``, ``o_m_arburst``
     - out
     - 8, 3, 2
     - Always 1 and 5. INCR from beat 0, or WRAP from beat 1 (see Fills).
   * - ``i_m_rvalid``, ``o_m_rready``
     - in, out
     - 1
     - R handshake. The slice may hold ``o_m_rready`` low.
   * - ``i_m_rid``
     - in
     - 5
     - ARID of the fill.
   * - ``i_m_rdata``
     - in
     - 256
     - Fill beat, in the burst order of its AR.
   * - ``i_m_rresp``
     - in
     - 2
     - Anything but OKAY poisons all four words of the beat.
   * - ``i_m_rlast``
     - in
     - 1
     - Last beat. The slice takes the position of a beat in its burst from it, so the beat
       with RLAST low must come first.
   * - ``i_m_ruser``
     - in
     - 4
     - Poison bit per 64-bit word of the beat.
   * - ``o_m_awvalid``, ``i_m_awready``
     - out, in
     - 1
     - AW handshake.
   * - ``o_m_awid``
     - out
     - 5
     - Write-back buffer entry, 0 to 15 (bit 4 is zero).
   * - ``o_m_awaddr``
     - out
     - 46
     - Line base address.
   * - ``o_m_awlen``, ``o_m_awsize``, ``o_m_awburst``
     - out
     - 8, 3, 2
     - Always 1, 5 and INCR.
   * - ``o_m_wvalid``, ``i_m_wready``
     - out, in
     - 1
     - W handshake.
   * - ``o_m_wdata``
     - out
     - 256
     - Write-back beat, corrected, beat 0 first.
   * - ``o_m_wstrb``
     - out
     - 32
     - Always all ones.
   * - ``o_m_wlast``
     - out
     - 1
     - High on the second beat.
   * - ``o_m_wuser``
     - out
     - 4
     - Poison bit per 64-bit word, set for a word that stayed uncorrectable.
   * - ``i_m_bvalid``, ``o_m_bready``
     - in, out
     - 1
     - B handshake.
   * - ``i_m_bid``
     - in
     - 5
     - AWID of the write-back.
   * - ``i_m_bresp``
     - in
     - 2
     - SLVERR or DECERR is logged as an error (see Errors).

APB
~~~

APB runs on the slice clock with APB3 signals. There is no ``PSTRB`` or ``PPROT``, so every
write is a full 32-bit write.

.. list-table::
   :header-rows: 1
   :widths: 20 8 8 64

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``i_psel``, ``i_penable``
     - in
     - 1
     - Select and access phase.
   * - ``i_pwrite``
     - in
     - 1
     - 1 for a write.
   * - ``i_paddr``
     - in
     - 12
     - Byte address. Bits [1:0] are ignored.
   * - ``i_pwdata``
     - in
     - 32
     - Write data.
   * - ``o_prdata``
     - out
     - 32
     - Read data, valid while ``o_pready`` is high in the access phase.
   * - ``o_pready``
     - out
     - 1
     - Low until the array initialization is done. After it, every access completes in its
       first access cycle.
   * - ``o_pslverr``
     - out
     - 1
     - High for an access to an unmapped address.

Bank hint sideband
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 8 8 64

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``o_hint_valid``
     - out
     - 1
     - One-cycle pulse for every DIRTY line this slice selects for write-back.
   * - ``o_hint_bank``
     - out
     - 8
     - Bank ID of that line.
   * - ``i_peer_valid``
     - in
     - 2
     - One valid bit per peer input.
   * - ``i_peer_bank``
     - in
     - 2 x 8
     - Bank ID announced by another slice. Sets its tracker bit.
   * - ``i_clear_valid``
     - in
     - 4
     - One valid bit per memory controller. The port index is the channel.
   * - ``i_clear_bank``
     - in
     - 4 x 6
     - Subchannel, bank group and bank, bits [5:0] of the bank ID. Clears tracker bit
       {port index, ``i_clear_bank``}.

Requests at the slave port
--------------------------

Supported requests
~~~~~~~~~~~~~~~~~~

A request is supported when all of these hold:

- AxSIZE is 5 (32 bytes per beat).
- AxBURST is INCR or WRAP.
- AxLEN is 0 or 1.
- A WRAP burst has AxLEN 1 and a 32-byte aligned address (PA[4:0] zero).
- An INCR burst with AxLEN 1 starts in beat 0 (PA[5] zero), so it stays within the line.

An INCR burst with AxLEN 0 is supported at any address, and an INCR burst with AxLEN 1 may
start at any byte of beat 0. The unaligned bytes below the start address are still inside the
beat. A read returns the whole beat, and a write changes only the strobed bytes.

The beats of a burst map onto the halves of the line as follows.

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

A write with no strobe set is still a write. It makes the line DIRTY and its B is OKAY.

Unsupported requests
~~~~~~~~~~~~~~~~~~~~

Every other request (FIXED or reserved burst type, another size, AxLEN above 1, a WRAP that
breaks the rules above, an INCR that would leave the line) is answered SLVERR and touches no
state: no tag, replacement, tracker or memory change, no AR or AW on the master port and no
error log entry.

- An unsupported read returns ARLEN + 1 beats, each with RRESP SLVERR, zero data and RLAST on
  the last.
- An unsupported write takes all of its W beats up to WLAST and then gets one B with SLVERR.
- Both responses keep their place among the responses of their ID (see Ordering).

Exclusive accesses (AxLOCK 1) are served as normal accesses and answered OKAY, which tells the
master that the exclusive access failed. AxCACHE and AxPROT are ignored, so every request is
cached.

What a request does
~~~~~~~~~~~~~~~~~~~

The cache keeps one state per way: INVALID, CLEAN or DIRTY. The table gives what each
supported request does. Replacement state is covered in Replacement, and a line that has a
miss tracker (MSHR) or sits in the write-back buffer (WBQ) is covered in Where requests
meet.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Request
     - Outcome
   * - Read hit
     - Data from the cache. State unchanged.
   * - Read miss
     - A victim way is chosen and written back if DIRTY. The line is fetched (from the WBQ
       when it is there, otherwise from memory) and installed CLEAN. The read is answered
       from the filled line.
   * - Write covering all 64 bytes, hit
     - Line overwritten, DIRTY.
   * - Write covering all 64 bytes, miss
     - A victim way is chosen and written back if DIRTY. The line is installed DIRTY with the
       write data. Nothing is fetched.
   * - Partial write, hit
     - Strobed bytes merged into the line, DIRTY.
   * - Partial write, miss
     - A victim way is chosen and written back if DIRTY. The line is fetched as for a read
       miss, installed DIRTY, and the strobed bytes are merged after the fill.

A write's coverage is the union of the strobes of its beats over the 64 bytes of the line.

Read responses
~~~~~~~~~~~~~~

A read of AxLEN 0 returns one beat and a read of AxLEN 1 returns two, in the beat order above,
with RLAST on the last. RRESP is given per beat. It is SLVERR when any of the four 64-bit words
of that beat is uncorrectable or poisoned, and OKAY otherwise. RDATA of a SLVERR beat is not
defined and must not be checked, except that an unsupported read returns zero.

A read never gets EXOKAY or DECERR.

Write responses
~~~~~~~~~~~~~~~

Every write gets one B: OKAY when supported, SLVERR when not. The B of a supported write is
sent when the write has been ordered against every later request, which can be before its data
reaches the array (for example a partial write that waits for a fill). A read whose AR
handshake comes after that B handshake sees the write.

Ordering
~~~~~~~~

- R bursts of one ARID come in AR order, and B responses of one AWID in AW order.
  Unsupported requests keep their place in these orders.
- Across IDs, the order of responses is free. Reads and writes are not ordered against each
  other, even with the same ID.
- R bursts never interleave. Once the first beat of a two-beat burst has been sent, the next R
  beat is its second beat. Idle cycles between the two beats can happen, except in a burst
  served from its fill (see Fills), whose beats are all held in the slice before the first
  one is sent.
- Writes take effect in AW order. The slice keeps one AW queue and issues writes from its head
  only, so of two writes to one byte the one with the later AW handshake always leaves its
  data.
- Reads of one ARID take effect in AR order. Reads of different IDs can take effect in any
  order.

A read returns its line as it stands after a prefix, in AW order, of the supported writes to
that line.
The prefix holds every write whose B handshake came before the read's AR handshake, and no
write whose AW or last W handshake came after the read's first R beat. Both beats of a read
come from the same prefix, and a later read of the same ARID never sees a shorter prefix.

Performance targets
~~~~~~~~~~~~~~~~~~~

The slice issues at most one request per two cycles into its tag pipeline, so the slave port
moves at most one line every two cycles.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Target
     - Value
   * - First R beat of a read hit after the AR handshake, slice idle
     - at most 14 cycles
   * - R-channel cycles busy under all-hit random reads of whole lines (two beats), RREADY
       always high
     - at least 90%
   * - Distinct banks holding writes when the controller model starts a drain, 16-requester
       write-heavy mix with a footprint of four times the slice, search enabled against
       disabled
     - at least 20% higher, hit rate within one percentage point
   * - Tracker, hash and search logic in the full-build synthesis
     - at most 4% of standard-cell area, excluding macros

Memory-side behaviour
---------------------

Fills
~~~~~

Every allocation that needs the old contents of a line and does not find the line in the WBQ
sends one AR: a read miss and a partial write miss. A full-line write miss sends none, and a
request that finds an MSHR for its line sends none.

- ARID is the MSHR index (0 to 31), ARLEN 1 and ARSIZE 5. When the request that allocated the
  MSHR is a read whose first beat is beat 1 (PA[5] 1), ARADDR is the line base plus 32 and
  ARBURST is WRAP, so the memory returns beat 1 first. Otherwise ARADDR is the line base and
  ARBURST is INCR.
- An ARID is reused only after both beats of its previous fill have been accepted, so at
  most one AR per ARID is outstanding.
- No two outstanding ARs are for the same line.
- No AR is sent for a line from the moment a write-back of that line is selected until its B.
- The memory returns the two beats of one burst in burst order, with RLAST on the second.
  Beats of different ARIDs may come in any order and interleave. The slice may hold
  ``o_m_rready`` low, for example while the way being filled still has queued reads of its
  old line, or while its buffer of early bursts (below) is full. It holds up to two accepted
  beats that it cannot write yet before ``o_m_rready`` falls, so a beat can be accepted before
  the condition that holds it back has cleared.

A beat with RRESP other than OKAY has all four of its words stored poisoned. A word with its
RUSER bit set is stored poisoned. Reads of a poisoned word get SLVERR on that beat (see
Errors). The line is still installed and the requests waiting for it are still served.

Reads served from the fill
~~~~~~~~~~~~~~~~~~~~~~~~~~

When the request that allocates an MSHR is a read (a read miss that finds no MSHR for its
line), its R burst is built from the fill beats as they arrive, from memory or from the WBQ,
instead of being read back from the array. The beats are still written into the array, and the
other requests waiting on the MSHR are served from the array as before.

- The burst carries the fill data. A beat is SLVERR when its fill beat had RRESP other than
  OKAY or any RUSER bit set, or, for a fill from the WBQ, when a word of it stayed
  uncorrectable. This is the response that a later read of the stored line would get.
- The fill logs its error events as before: one ``ERR_FILL_RESP`` or ``ERR_FILL_POISON`` per
  fill beat from memory, and ``ERR_WB_CE`` or ``ERR_WB_UE`` from the WBQ. The read itself logs
  no ``ERR_DATA_CE`` or ``ERR_DATA_UE``, because it does not read the array.
- The slice holds every beat of the burst before it sends the first one, so the burst is never
  waiting on memory once it has started. It is sent only after the MSHR has handed all of its
  other waiting requests to the array, which is also when the way stops being reserved.
- The burst keeps its place in the order of its ARID: every earlier read of that ARID has sent
  its last beat before the first beat of this burst, and a later read of the same ARID is
  issued only once this burst has been committed to R.
- The slice holds four such bursts (``EARLY_SLOTS``). When the first beat of a fill arrives for
  a read while all four places hold bursts that are not yet committed to R, that read is
  instead served from the array after the fill, like a waiting read. It then gets the same
  responses, and logs data events like any read of the array (see Errors). This needs four
  other such reads in flight, so with at most four reads outstanding at the slave port every
  read that allocates an MSHR is served from its fill.

Write-backs
~~~~~~~~~~~

Every DIRTY line that leaves the cache by eviction, by clean-all or by a set/way operation is
written back exactly once per departure, with the newest data.

- AWID is the WBQ entry (0 to 15), AWADDR the line base, AWLEN 1, AWSIZE 5, AWBURST INCR.
- W has two beats, beat 0 first, WSTRB all ones and WLAST on the second beat. W beats follow
  AW order. A W beat may be sent before, with or after its AW.
- WDATA is corrected. A word that stays uncorrectable is sent with its WUSER bit set.
- Write-backs of different lines are issued oldest first, in the order in which the lines were
  selected. A second write-back of a line waits until the first write-back of that line has
  had its B, so the newest data reaches memory last. Whether younger write-backs of other lines
  pass a waiting one is free.
- B responses may come in any order. An AWID is reused only after its B.
- A B with SLVERR or DECERR is logged as an uncorrectable error (kind ``ERR_WB_RESP``) with the
  line address, and sets the UE interrupt status. The line is not sent again.

Bank hint sideband
------------------

Bank IDs and the bank hash
~~~~~~~~~~~~~~~~~~~~~~~~~~

A bank ID has 8 bits: channel [7:6], subchannel [5], bank group [4:2] and bank [1:0]. The
slice computes the bank of a line with an XOR hash that must match the controllers' address
map. Bank-ID bit *b* is the parity of PA[39:6] ANDed with hash mask *b*:

``bank[b] = ^(PA[39:6] & HASH_MASK[b])``

Mask bit *j* selects PA[6 + *j*], so each mask is 34 bits wide (``MASK_W``). After reset, mask
*b* selects PA[17 + *b*] and PA[25 + *b*] (see the hash mask registers). PA[45:40] never enters
the hash.

Bank tracker
~~~~~~~~~~~~

The slice keeps a 256-bit tracker with one bit per bank ID. A set bit means that a write to
that bank is believed to be pending in a controller. Every bit is zero after reset.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Source
     - Effect
   * - Own selection
     - Every DIRTY line that the slice selects for write-back (eviction victims and
       maintenance write-backs) sets the bit of its bank. ``o_hint_valid`` is high in that
       same cycle with the bank on ``o_hint_bank``.
   * - Peer input *p*
     - ``i_peer_valid[p]`` sets bit ``i_peer_bank[p]``.
   * - Controller input *c*
     - ``i_clear_valid[c]`` clears bit {*c*, ``i_clear_bank[c]``}.
   * - Sweep
     - Clears one bit every ``INTERVAL`` cycles, in index order, and waits while the
       controller of that bit's channel sends a clear.

Inputs take effect at the end of the cycle in which they are valid. When a set and a clear
reach one bit in the same cycle, from any sources, the bit ends set, because the set announces
a write that the controller has not seen yet. Any number of sources may name one bank in one
cycle.

The sweep has a counter and a pointer, both zero after reset. While ``INTERVAL`` is zero the
counter stays at zero. Otherwise the sweep is due in a cycle where the counter is at least
``INTERVAL`` - 1. A due sweep clears the bit at the pointer, adds one to the pointer (modulo
256) and zeroes the counter, unless the controller input of the pointer's channel (input *c*
for pointer bits [7:6] equal to *c*) is valid in that cycle. In that case the sweep waits, and
the pointer and the counter keep their values. In every other cycle the counter counts up by
one.

The sweep is the tracker's age timeout. It keeps no age per bit. With the sweep on and
``INTERVAL`` unchanged, a bit is cleared at the latest 256 x ``INTERVAL`` cycles after it was
last set, plus one cycle for every cycle in that time in which the sweep waited. When no
controller input is valid in two consecutive cycles, each wait lasts one cycle at most, and
the bound is 256 x (``INTERVAL`` + 1) cycles. A bit can be cleared sooner, even in the cycle
after the set if the sweep reaches that bit then.

The outgoing hint is at most one pulse per two cycles. Its sequence of banks is the bank hash
of the write-back lines in the order in which they were selected. That is also the AW order,
except where a write-back waits for an older one of its own line (see Write-backs).

Hints steer only the choice of victim. A lost, late, stale or duplicated hint on any input
changes which line is evicted and never the data that any request sees.

Replacement
-----------

Each set has a 2-bit re-reference prediction value (RRPV) per way and a 4-bit MRU way. After
initialization every RRPV is 3 and MRU is way 0.

A way is reserved from the pass that allocates it with an MSHR (a read miss or a partial write
miss) until the MSHR has finished (fill written and waiting requests handed on). A full-line
write miss reserves nothing. A reserved way is never a victim and is never
read as a normal hit, because the MSHR wins over the tag.

RRIP victim
~~~~~~~~~~~

An allocation (read miss, partial write miss or full-line write miss) chooses its victim from
the unreserved ways:

#. If an unreserved way is INVALID, the lowest such way is the victim. RRPVs are not aged.
#. Otherwise let *m* be the largest RRPV among the unreserved ways. Every way of the set,
   reserved or not, gets 3 - *m* added to its RRPV, saturating at 3. The victim is the lowest
   unreserved way whose RRPV is now 3.

A tag entry with an uncorrectable error counts as INVALID here.

Updates
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Event
     - RRPV and MRU
   * - Hit on a valid unreserved way
     - RRPV of the way 0, MRU the way
   * - Request that finds an MSHR for its line
     - RRPV of the reserved way 0, MRU that way
   * - Allocation
     - RRPV of the victim way 2 (after any aging), MRU the victim way
   * - Maintenance step, unsupported request
     - no change

A set whose 16 ways are all reserved takes no allocation. Requests to it wait at issue (see
Where requests meet).

Bank-aware search
~~~~~~~~~~~~~~~~~

When the search is enabled (``SEARCH_DIS`` = 0), an allocation runs it when its RRIP victim is
CLEAN, or DIRTY with its bank marked in the tracker. An INVALID RRIP victim always stands, and
so does a DIRTY one whose bank is not marked.

- A candidate is a way that is valid, DIRTY, unreserved, not the MRU way of the set, whose tag
  entry reads without any error, and whose bank is not marked.
- Among the candidates, the search takes the highest RRPV, then prefers a bank group key (bank
  ID bits [7:2], which hold channel, subchannel and bank group) different from the last key,
  then the lowest way. Aging raises every unreserved way by the same amount, so the order is the
  same before and after it.
- With no candidate, the RRIP victim stands.

The chosen way replaces the RRIP victim in every respect. It is written back, its bank sets the
tracker bit and goes out on ``o_hint_bank``, and it takes the new line with RRPV 2 as the MRU
way. The other ways are aged exactly as for the RRIP victim.

The last key is the bank group of the last DIRTY line that this slice selected for write-back,
by eviction or by a maintenance step. It is zero after reset. A search compares against the key
left by every pass issued before its own.

A search tests way w against the tracker as registered at the end of cycle I + w/4 of its pass
(w/4 rounded down, so ways 0 to 3 at the end of the I cycle and ways 12 to 15 three cycles
later), so every tracker input up to and including that cycle counts for that way (own
selections, peer sets, controller clears and the sweep) and no later one does.

Note that the own selection of the pass just ahead reaches the tracker at that pass's W, which
can come after the I cycle of the next pass, so the next search may not see it. The I cycle is
not visible at the ports. A model that predicts victims exactly under the search must either
keep the tracker inputs and the sweep quiet while a request is in flight, or accept the victim
for any tracker values from the request's address handshake to its response, taken group by
group (each group of four ways may see a different value). ``SEARCH_DIS`` is
read once per pass, in the cycle after I.

The lanes that compute bank IDs read ways 0 to 3 from the tag macro before SECDED correction.
When the RRIP victim, or the way of a maintenance step, is one of those ways and its tag entry
holds a corrected error, its bank for the tracker test, the tracker set and ``o_hint_bank`` is
the hash of the stored bits and can differ from the bank of the line. This changes only the
victim choice and the hint, never data.

Predicting victims from the ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Passes on one set run in the order of their requests' issue, which the model does not see
directly. A model predicts victims exactly when requests to one set are issued one at a time,
each after the previous one to that set has completed. A reservation is known to be present
for a request whose response (last R beat or B) comes before the MSHR's last fill beat is
accepted, and known to be gone for a request whose address handshake comes after the first R
beat of a read that waited on that MSHR. A fill from the WBQ has no visible fill beat, so the
first bound does not apply to it.

When no other request, MSHR or maintenance step is in flight, a reservation is also known to
be gone for a request whose address handshake comes after the cycle in which the MSHR's last
fill beat is accepted, provided that beat came 5 or more cycles after its AR handshake. For a
fill from the WBQ this holds for a request whose address handshake comes 9 or more cycles
after the B handshake of the write that allocated the MSHR. Both points move one cycle later
for each further request waiting on the MSHR. Between the known points, the model must accept
both.

A WBQ entry stops being a fill source at the B handshake of its write-back, so an allocation
that needs the old contents of its line, by a request whose address handshake comes in that
cycle or later, sends an AR unless a newer WBQ entry of the line exists.

Where requests meet
-------------------

The table covers every place where two requests, or a request and an internal operation,
meet on one line, set, ID or buffer entry. Pass order means the order in which requests enter
the tag pipeline. The pipeline takes its sources (the AR queue head, the ID wait buffer head,
the AW queue head once its W data is complete, and the maintenance sequencer) in round robin,
so pass order between a read and a write is not visible at the ports and is free.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Meeting
     - Outcome
   * - Read and write to one line, both outstanding
     - Order free. The read sees either all of the write or none of it (see Ordering for the
       exact envelope).
   * - Two writes to one line, different IDs
     - The later AW handshake leaves its data. B order across IDs is free.
   * - Two writes to one line, same ID
     - The later AW leaves its data. B in AW order.
   * - Two reads of one line, different IDs
     - Order free. Each read sees a prefix of the writes as in Ordering.
   * - Request to a line with an MSHR
     - Attached to the MSHR and served after the fill, in pass order. A write gets its B at
       once, makes the line DIRTY, and every later request to the line waits behind it. At
       most five requests (the first and four more) wait on one MSHR.
   * - Request to a line in the WBQ
     - A miss filled from the newest WBQ entry of that line, never from memory. No AR is sent.
   * - Hit on a line just chosen as victim
     - The victim way takes the new tag in the same pass. A later request for the old line
       misses and, if the old line was DIRTY, is filled from its WBQ copy, otherwise from
       memory. Reads of the old line queued earlier still return the old data.
   * - Fill for a way whose old line still has queued reads or write-back reads
     - The fill waits for them (``o_m_rready`` may drop), so they return the old line.
   * - Second eviction of a line still in the WBQ
     - A new WBQ entry. The older entry stops being a fill source at once. The new AW waits
       for the older entry's B, so memory ends with the newest data.
   * - Write to a line whose write-back is in flight
     - A miss as in the row on the WBQ above. When the line is evicted again, the rule on
       second evictions applies.
   * - B of a write-back arriving between the lookup of a miss that hits that WBQ entry and the
       fill
     - The lookup pins the entry in its own cycle, with priority over a B in the same cycle.
       The entry is freed only after the fill has read it, so the fill never reads another
       line's data.
   * - Many reads of one ID with misses, ID wait buffer full
     - A read whose ID waits on a miss moves to a four-entry ID wait buffer, so reads of other
       IDs behind it keep going. When the buffer is full, the AR queue head waits too. Order
       within an ID is kept. Progress is assured because every ID hold is released by the
       completion of a miss.
   * - Set full (16 ways reserved)
     - Every read or write to that set waits at issue until one of its MSHRs finishes. Later
       requests in the same queue wait behind it.
   * - Merge full (five requests on one MSHR)
     - A sixth request to the line waits at issue until the MSHR finishes, then hits.
   * - All 32 MSHRs busy
     - Reads and partial writes wait at issue, even ones that would hit. Full-line writes go
       on.
   * - All 16 WBQ entries busy
     - Every request waits at issue until a write-back's B frees an entry.
   * - Write data buffer full (8 lines)
     - ``o_s_wready`` stays low until a write's data has been moved into the array.
   * - Unsupported request between supported ones of its ID
     - SLVERR in its place in the ID order.
   * - Peer set and controller clear on one bank, same cycle
     - Bit set. The same holds for an own selection or the sweep against a set.
   * - Due sweep and a controller clear in the sweep bit's channel, same cycle
     - The controller's bit is cleared and the sweep waits, even when both name one bank.
   * - Clean-all and misses in flight
     - A reserved way is waited for and then cleaned. A line filled by a write miss during
       the walk is cleaned if the walk reaches its way after the fill.
   * - Set/way operation on a reserved way
     - The step waits until the MSHR finishes, then acts on the newly filled line.
   * - Maintenance step and a request on one set
     - Pass order, free. A read returns the same data either way, from the cache before the
       step or from the WBQ or memory after it.

Completion bound
----------------

The bound below is what the testbench watchdog enforces. It is a conservative figure, not the
result of a proof.

Assume the master port always accepts (``i_m_arready``, ``i_m_awready`` and ``i_m_wready``
high), the memory offers every R beat within *L* cycles of its AR handshake and every B within
*L* cycles of the last W beat, and the slave port always accepts responses (``i_s_rready`` and
``i_s_bready`` high). With at most *N* requests outstanding at the slave port:

- every read completes (RLAST handshake) within 256 + *N* x (*L* + 64) cycles of its AR
  handshake,
- every write completes (B handshake) within 256 + *N* x (*L* + 64) cycles of the later of its
  AW handshake and its last W handshake.

The bound holds while a maintenance operation runs. With no request traffic, a set/way
operation ends (BUSY low) within 256 + 3 x *L* cycles of GO, and a clean-all ends within
``SETS`` x (128 + *L*) cycles of GO.

Errors
------

Tags carry SECDED per way entry and data carries SECDED per 64-bit word. A poisoned word is
stored with a fixed code that always decodes as uncorrectable.

.. list-table::
   :header-rows: 1
   :widths: 32 50 18

   * - Event
     - Handling
     - Logged kind
   * - Single-bit tag error
     - Corrected in the pass, which goes on with the corrected entry and writes it back.
     - ``ERR_TAG_CE``
   * - Double-bit tag error
     - The way is treated as INVALID, its line is dropped without write-back, and the entry is
       written back INVALID with good check bits.
     - ``ERR_TAG_UE``
   * - Correctable data word read
     - Corrected in the R data or in a read-modify-write. A read leaves the stored word as it
       is.
     - ``ERR_DATA_CE``
   * - Uncorrectable or poisoned data word read
     - RRESP SLVERR on that beat.
     - ``ERR_DATA_UE``
   * - Partial write over an uncorrectable or poisoned word
     - The word is stored poisoned. A write that covers the whole word stores it clean. The
       read-modify-write reads both beats of the line, and each beat with an uncorrectable or
       poisoned word logs one ``ERR_DATA_UE``, whether or not the write covers the word.
     - ``ERR_DATA_UE``
   * - Fill beat with RRESP other than OKAY
     - All four words of the beat stored poisoned. A read served from the fill gets SLVERR on
       that beat.
     - ``ERR_FILL_RESP``
   * - Fill beat with an RUSER bit set
     - That word stored poisoned. A read served from the fill gets SLVERR on that beat.
     - ``ERR_FILL_POISON``
   * - Correctable word in write-back data
     - Corrected on W and on a fill from the WBQ.
     - ``ERR_WB_CE``
   * - Uncorrectable word in write-back data
     - Sent with its WUSER bit set. A fill from the WBQ stores it poisoned.
     - ``ERR_WB_UE``
   * - Write-back B with SLVERR or DECERR
     - Logged with the line address. A clean-all or set/way operation waiting on that entry
       reports failure.
     - ``ERR_WB_RESP``

A victim read copies the stored words with their check bits into the WBQ and logs nothing.
An error in victim data is found and logged by the WBQ when it sends the word on W or forwards
it to a fill.

A double-bit error in the entry of a DIRTY way loses that line's data. The tag cannot be
trusted, so the line's address is unknown beyond its set, and the line cannot be written back.
The loss is reported only through the error log (``ERR_TAG_UE`` with the set and way) and the
``UE`` bit of ``IRQ_STATUS``, which raises ``o_irq`` when enabled. A later read of that address
misses and returns the older data of memory, or of a WBQ entry still holding the line, with
OKAY.

A double-bit error in the entry of a reserved way is handled like any other, so the entry is
written back INVALID, unless the same pass rewrites it (a write attaching to the way's MSHR
marks it DIRTY again with the MSHR's line). The MSHR still serves its waiting requests. Once it
finishes, the line is not found, and later requests for it miss.

An event covers one pass (tag), one beat (data and write-back) or one fill beat. It is
uncorrectable when any word it covers is, and a fill beat with both a response error and RUSER
bits gives ``ERR_FILL_RESP``. Correctable kinds are ``ERR_TAG_CE``, ``ERR_DATA_CE`` and
``ERR_WB_CE``, and every other kind is uncorrectable.

Each of the four sources (tag pipeline, data array, miss trackers, WBQ) reports at most one
event per cycle. A source that finds several in one cycle (two data beats read in one cycle,
or a write-back B error with a W beat error) reports an uncorrectable one ahead of a
correctable one, and a B error ahead of a data error. The others are neither logged nor
counted, so the model must accept counts lower than its prediction by the number of such
coincidences. A test that injects one error at a time gets exact counts.

A read served from its fill (see Fills) logs no data event. With more than four reads
outstanding at the slave port, a read that allocates an MSHR may be served from the array
instead, and then each beat of it with a poisoned or uncorrectable word adds one
``ERR_DATA_UE``, and each beat with only a correctable word one ``ERR_DATA_CE``. Counts are
therefore exact only with at most four reads outstanding. Beyond that, a model must accept
either count for such a read, and either value of ``OVERFLOW``.

The logged location is the line address and the way. Fill and write-back events carry the full
line address. Tag and data events carry only the set, in the set-index bits of the line
address, with every other bit zero. A tag event carries the lowest way with an error of the
reported kind, a fill event the way being filled, a data event the way that holds the line,
and a write-back event way 0.

Registers
---------

Registers are 32 bits wide at word-aligned offsets. Reserved bits read zero and ignore writes.
A read or write of an offset not in the map is answered with ``o_pslverr`` high, reads zero
and changes nothing. A write to a read-only register is ignored without an error.

Access types: RW read and write, RO read only, W1S write 1 to start (reads 0), W1C write 1 to
clear, WC any write clears.

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Offset
     - Name
     - Contents
   * - 0x000
     - ``ID``
     - Block identity and build
   * - 0x004
     - ``CTRL``
     - Search disable
   * - 0x008
     - ``SWEEP``
     - Sweep interval
   * - 0x010
     - ``SETWAY_CTRL``
     - Set/way operation request
   * - 0x014
     - ``SETWAY_STATUS``
     - Set/way operation status
   * - 0x018
     - ``CLEANALL_CTRL``
     - Clean-all request
   * - 0x01C
     - ``CLEANALL_STATUS``
     - Clean-all status
   * - 0x020
     - ``IRQ_STATUS``
     - Interrupt status
   * - 0x024
     - ``IRQ_ENABLE``
     - Interrupt enable
   * - 0x030
     - ``ERR_INFO``
     - First error: valid, overflow, kind, way
   * - 0x034
     - ``ERR_LINE_LO``
     - First error: line address bits [31:0]
   * - 0x038
     - ``ERR_LINE_HI``
     - First error: line address bits [39:32]
   * - 0x03C
     - ``ERR_COUNT``
     - Correctable and uncorrectable event counts
   * - 0x040 + 8 x *n*
     - ``HASH_MASK_LO[n]``, *n* = 0 to 7
     - Bank hash mask *n*, bits [31:0]
   * - 0x044 + 8 x *n*
     - ``HASH_MASK_HI[n]``, *n* = 0 to 7
     - Bank hash mask *n*, bits [33:32]

Offsets 0x00C, 0x028, 0x02C and 0x080 to 0xFFC are unmapped.

Fields
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 10 16 8 14 34

   * - Register
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - ``ID``
     - [31:16]
     - ``PART``
     - RO
     - 0x4C4C
     - Block code.
   * -
     - [15:12]
     - ``MAJOR``
     - RO
     - 1
     - Major version.
   * -
     - [11:8]
     - ``MINOR``
     - RO
     - 0
     - Minor version.
   * -
     - [4:0]
     - ``SET_BITS``
     - RO
     - 11 or 8
     - log2 of ``SETS``: 11 in the full build, 8 in the layout build.
   * - ``CTRL``
     - [0]
     - ``SEARCH_DIS``
     - RW
     - 0
     - 1 disables the bank-aware search. The tracker and hints keep running.
   * - ``SWEEP``
     - [15:0]
     - ``INTERVAL``
     - RW
     - 16 (``SWEEP_RESET``)
     - Cycles per swept tracker bit. 0 disables the sweep.
   * - ``SETWAY_CTRL``
     - [10:0]
     - ``SET``
     - RW
     - 0
     - Set of the operation. Bits above ``SET_BITS`` - 1 read zero.
   * -
     - [19:16]
     - ``WAY``
     - RW
     - 0
     - Way of the operation.
   * -
     - [24]
     - ``INV``
     - RW
     - 0
     - 0 clean, 1 clean and invalidate.
   * -
     - [31]
     - ``GO``
     - W1S
     - 0
     - Starts the operation with the fields written in the same write.
   * - ``SETWAY_STATUS``
     - [0]
     - ``BUSY``
     - RO
     - 0
     - Operation in progress.
   * -
     - [1]
     - ``FAIL``
     - RO
     - 0
     - A write-back the operation waited for or started got an error response. Cleared by the
       next GO of a set/way operation.
   * - ``CLEANALL_CTRL``
     - [0]
     - ``GO``
     - W1S
     - 0
     - Starts a clean-all.
   * - ``CLEANALL_STATUS``
     - [0]
     - ``BUSY``
     - RO
     - 0
     - Clean-all in progress.
   * -
     - [1]
     - ``DONE``
     - RO
     - 0
     - Set when a clean-all ends. Cleared by the next GO.
   * -
     - [2]
     - ``FAIL``
     - RO
     - 0
     - A write-back the clean-all waited for or started got an error response. Cleared by the
       next clean-all GO.
   * - ``IRQ_STATUS``
     - [0]
     - ``CE``
     - W1C
     - 0
     - A correctable error event occurred.
   * -
     - [1]
     - ``UE``
     - W1C
     - 0
     - An uncorrectable error event occurred.
   * -
     - [2]
     - ``CLEANALL_DONE``
     - W1C
     - 0
     - A clean-all ended.
   * -
     - [3]
     - ``SETWAY_DONE``
     - W1C
     - 0
     - A set/way operation ended.
   * - ``IRQ_ENABLE``
     - [3:0]
     - as ``IRQ_STATUS``
     - RW
     - 0
     - Enables the matching status bit onto ``o_irq``.
   * - ``ERR_INFO``
     - [0]
     - ``VALID``
     - W1C
     - 0
     - The log holds an error. Writing 1 clears the whole log (``ERR_INFO``, ``ERR_LINE_LO``,
       ``ERR_LINE_HI``).
   * -
     - [1]
     - ``OVERFLOW``
     - RO
     - 0
     - Another event came while the log was held or in the same cycle as the logged one.
   * -
     - [7:4]
     - ``KIND``
     - RO
     - 0
     - ``err_kind_e`` code of the logged event (table below).
   * -
     - [11:8]
     - ``WAY``
     - RO
     - 0
     - Way of the logged event.
   * - ``ERR_LINE_LO``
     - [31:0]
     - ``LINE``
     - RO
     - 0
     - Line address bits [31:0], that is PA[37:6].
   * - ``ERR_LINE_HI``
     - [7:0]
     - ``LINE``
     - RO
     - 0
     - Line address bits [39:32], that is PA[45:38].
   * - ``ERR_COUNT``
     - [15:0]
     - ``CE``
     - RO, WC
     - 0
     - Correctable events, saturating at 0xFFFF. Any write clears both counts.
   * -
     - [31:16]
     - ``UE``
     - RO, WC
     - 0
     - Uncorrectable events, saturating at 0xFFFF.
   * - ``HASH_MASK_LO[n]``
     - [31:0]
     - ``MASK``
     - RW
     - see below
     - Mask bits [31:0], selecting PA[37:6].
   * - ``HASH_MASK_HI[n]``
     - [1:0]
     - ``MASK``
     - RW
     - 0
     - Mask bits [33:32], selecting PA[39:38].

The reset value of hash mask *n* has bits 11 + *n* and 19 + *n* set, so bank-ID bit *n* is
PA[17 + *n*] XOR PA[25 + *n*]. The low words reset to:

.. list-table::
   :header-rows: 1

   * - *n*
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - ``HASH_MASK_LO[n]``
     - 0x00080800
     - 0x00101000
     - 0x00202000
     - 0x00404000
     - 0x00808000
     - 0x01010000
     - 0x02020000
     - 0x04040000

Error kind codes (``err_kind_e``):

.. list-table::
   :header-rows: 1

   * - Code
     - Kind
     - Class
   * - 1
     - ``ERR_TAG_CE``
     - correctable
   * - 2
     - ``ERR_TAG_UE``
     - uncorrectable
   * - 3
     - ``ERR_DATA_CE``
     - correctable
   * - 4
     - ``ERR_DATA_UE``
     - uncorrectable
   * - 5
     - ``ERR_FILL_RESP``
     - uncorrectable
   * - 6
     - ``ERR_FILL_POISON``
     - uncorrectable
   * - 7
     - ``ERR_WB_CE``
     - correctable
   * - 8
     - ``ERR_WB_UE``
     - uncorrectable
   * - 9
     - ``ERR_WB_RESP``
     - uncorrectable

Configuration changes
~~~~~~~~~~~~~~~~~~~~~

The hash masks, ``SEARCH_DIS`` and ``INTERVAL`` may be written at any time. They change only
bank IDs and victim choice, so data is never affected. A model that predicts victims or hint
banks exactly should change them only while no request is outstanding. A written ``INTERVAL``
is used by the sweep from the cycle after the APB access cycle, and the interval count it is
compared with is not reset by the write.

Set/way operations
~~~~~~~~~~~~~~~~~~

A write with ``GO`` set starts a set/way operation on the written ``SET``, ``WAY`` and ``INV``.
The operation is one maintenance step on that way:

- A DIRTY line is written back. Clean leaves it CLEAN, clean and invalidate leaves it INVALID.
- A CLEAN line is left CLEAN by clean and made INVALID by clean and invalidate.
- An INVALID way is left alone.
- A reserved way is waited for, and the step then acts on the line that was filled into it.

``BUSY`` rises in the cycle after the ``GO`` write. When the step has completed, the operation
records which WBQ entries are occupied at that moment. ``BUSY`` falls once every one of those
entries has had its B, so a line written back by the step is in memory when ``BUSY`` reads 0.
``SETWAY_DONE`` is then set in ``IRQ_STATUS``. ``FAIL`` is set when any of the recorded entries
got SLVERR or DECERR, even if the entry held a line from ordinary traffic, and also when a
write-back that the operation itself started got one before the entries were recorded.

A write to ``SETWAY_CTRL`` while a set/way operation or a clean-all is busy is ignored, all of
its fields included.

Clean-all
~~~~~~~~~

Writing 1 to ``CLEANALL_CTRL.GO`` starts a walk over every way of every set, in order of set
and then way. Each step is a clean of one way, so DIRTY lines are written back and left CLEAN.
Reserved ways are waited for and then cleaned. Request traffic goes on during the walk and
shares the tag pipeline with it.

When the walk ends, the sequencer records which WBQ entries are occupied. ``BUSY`` falls and
``DONE`` rises once every one of those entries has had its B, and ``CLEANALL_DONE`` is set in
``IRQ_STATUS``. At that point memory holds every write whose B handshake came before the GO
write, unless a later write to the same bytes has replaced it. ``FAIL`` works as for set/way
operations.

A GO while a set/way operation or a clean-all is busy is ignored.

Error log and interrupt
~~~~~~~~~~~~~~~~~~~~~~~

The log keeps the first event after it was last cleared. When several events arrive in one
cycle with the log empty, the one from the lowest source is logged (tag pipeline, then data
array, then miss trackers, then WBQ) and ``OVERFLOW`` is set. An event that arrives while
``VALID`` is 1 sets ``OVERFLOW`` and changes nothing else in the log. An event in the same
cycle as a clear of ``VALID`` is logged.

The counters count every event, logged or not, up to four in one cycle. An event in the same
cycle as a write to ``ERR_COUNT`` is counted after the clear.

``IRQ_STATUS`` bits are set by their events whether enabled or not. A set and a write-1-clear in
the same cycle leave the bit set. ``o_irq`` is registered and high while
``IRQ_STATUS & IRQ_ENABLE`` is nonzero. It rises by the second cycle after the event that sets
an enabled status bit.

Reset and initialization
------------------------

The slice has one clock domain and one synchronous active-low reset. A reset must hold
``i_rst_n`` low for at least one rising edge of ``i_clk``. The AXI peers on both ports and the
APB master are reset together with the slice, as AMBA requires for the two ends of an
interface, so a reset abandons every transaction in flight on every port with no response.

- From the first rising edge at which ``i_rst_n`` is sampled low, and for as long as it stays
  low, every valid and ready output (``o_s_awready``, ``o_s_wready``, ``o_s_arready``,
  ``o_s_bvalid``, ``o_s_rvalid``, ``o_m_arvalid``, ``o_m_rready``, ``o_m_awvalid``,
  ``o_m_wvalid``, ``o_m_bready``, ``o_pready``) is low, as are ``o_hint_valid`` and ``o_irq``.
- The hint inputs are ignored while ``i_rst_n`` is low.
- A reset discards the cache contents, including DIRTY lines not yet written back. To keep
  their data, software runs a clean-all and waits for ``DONE`` before the reset.

After ``i_rst_n`` is sampled high, the slice initializes its arrays, one set per cycle: every
way INVALID, every RRPV 3, MRU way 0. Count the first cycle with ``i_rst_n`` high as cycle 1.
Until the initialization is done, ``o_s_awready``, ``o_s_wready``, ``o_s_arready`` and
``o_pready`` stay low and the master port issues nothing. The initialization is done by cycle
``SETS`` + 8 at the latest (2056 in the full build, 264 in the layout build), and from then on
an idle slice accepts a request or an APB access in the cycle it is offered. A reset during
the initialization restarts it, and the bound counts from the new release. Masters may drive
their valid signals at any time after the reset ends.

The hint inputs take effect from cycle 1, during the initialization too, and the sweep counter
runs from cycle 1.

State after reset and initialization:

- Every line is INVALID, so the first access to any line misses. The first allocation in a set
  takes way 0, the next one way 1, and so on.
- Every register holds its reset value. The error log and counters are empty and no interrupt
  is pending.
- The bank tracker is all zero, the sweep counter and pointer are zero, and the key of the last
  selection is zero.
- No MSHR or WBQ entry is in use.

An access in the first cycle after the initialization behaves like any other: a read misses,
sends one AR and returns memory data, and a write allocates way 0 of its set.

Array access for error injection
--------------------------------

Testbenches inject array errors by flipping stored bits in the simulation model of the RAM
wrapper. This is a simulation hook only. The product has no error-injection switch, and under
``SYNTHESIS`` the arrays are ASAP7 macros with no such path. Paths are relative to the slice
instance. Every array below is a ``memory`` array of ``cml_sram_1p`` in the instance
``g_flops``, written and read one word per index.

.. list-table::
   :header-rows: 1

   * - Array
     - Path
     - Index
     - Word layout, low bits first
   * - Tag row
     - ``u_tag_pipe.u_tag_ram.g_flops.memory``
     - set
     - way *w* at bits [*w* x ``TAG_ENTRY_W`` +: ``TAG_ENTRY_W``], each entry as tag
       (``TAG_W``), state (2 bits: 0 INVALID, 1 CLEAN, 2 DIRTY), check bits (``TAG_CHECK_W``)
   * - Data beat *b* (PA[5] = *b*)
     - ``u_data.g_bank[b].u_sram.g_flops.memory``
     - {set, way}
     - four 72-bit words, word *k* (PA[4:3] = *k*) at bits [72 x *k* +: 72] as data (64 bits),
       then check bits (8)
   * - WBQ beat *b*
     - ``u_wbq.g_bank[b].u_sram.g_flops.memory``
     - write-back entry (AWID)
     - as the data beat

A flip is seen by the next read of that word. A pass writes back the whole tag row it read
at W when it allocates, when it is a write hit or a write attaching to an MSHR (these rewrite
their way even when its state does not change), when a maintenance step changes a line's state,
and when it corrects a tag error. A read hit or a read attaching to an MSHR with no tag error
does not write the row. A flip that lands in a tag row between a pass's read at I and its
write at W is lost when that pass writes the row, and no event is logged for it. One flipped bit in a tag entry or data word is a
correctable error, two are uncorrectable. The way that holds a line is visible at the ports
only through the victim rule, so tests that target a line's entry first place the line in a
known way (for example the first allocation in an empty set takes way 0).

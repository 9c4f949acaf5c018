Canmore-LLC slice microarchitecture
===================================

The slice is built around single-port SRAM macros. Tags, replacement state and data each get
one read or one write per macro per cycle, and every structure below is arranged so that a
request needs exactly that. Requests and maintenance steps travel through one tag pipeline as
passes. A pass reads the tag and replacement rows of its set, decides, and writes the rows back
two or four cycles later. Data moves separately through an in-order data-op queue in front of
two beat banks. Misses are tracked by 32 MSHRs, and DIRTY victims wait in a 16-entry
write-back buffer (WBQ) until memory has accepted them.

What the ports do is specified in the slice interface specification. This note covers how the
RTL does it and why.

Block diagram
-------------

::

          AXI4 slave                 APB                peer sets, clears
       AR   AW   W    B               |                        |
        |    |   |    ^               |                        |
     +--v----v---v----+--+     +------v------+   masks   +-----v------+
     |    cml_req_in     |<----+   cml_csr   +---------->|  cml_blp   +--> hint out
     |                   |steps|             |   sweep   |            |
     +-------+------^----+     +--^-------^--+           +--^------+--+
      passes |      | B     errors|       | results  own set|      | tracker
     +-------v------+-------------+-------+-----------------+------v--+
     |               cml_tag_pipe (with cml_repl)                     |
     +-------+--------------------+----------------------+------------+
         ops |      alloc, attach |           alloc, pin |
     +-------v------+  fill  +----v--------+  forward  +-v-----------+
     |   cml_data   |<-------+  cml_mshr   |<----------+   cml_wbq   |
     |              +------->|             |           |             |
     +---+------+---+ retire +------+------+           +--^-------+--+
         |      |                   |                     |       |
         |      +---------- victim data ------------------+       |
         v                          v                             v
     slave R                   master AR, R              master AW, W, B

``cml_pkg`` holds the parameters, field widths and types. ``cml_sram_1p`` wraps every RAM,
``cml_secded_enc`` and ``cml_secded_dec`` implement the codes, and ``cml_fifo`` and
``cml_skid`` are the queue and register-slice primitives. The top level is ``cml_llc``.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - Job
   * - ``cml_req_in``
     - AXI4 slave. AR and AW queues (4 each), the write data buffer (WDB, 8 line images with
       byte masks), request checks, the ID wait buffer, holds and credits, round-robin issue
       into the tag pipeline, and the 4-entry B queue.
   * - ``cml_tag_pipe``
     - Pass pipeline over the tag and replacement rows, tag SECDED, hit and miss decision,
       MSHR and WBQ lookups, allocation, B and data-op generation, array initialization.
       Contains ``cml_repl`` and ``cml_tag_lanes``, the lane selection and pass length.
   * - ``cml_repl``
     - SRRIP update and the RRIP victim. Contains ``cml_repl_search``, the bank-aware search
       (four lanes, tracker look-up, candidate choice and last key).
   * - ``cml_mshr``
     - 32 miss trackers, line CAM and reserved-way mask, waiting lists, AR issue, fill beats
       from R or from the WBQ, completion streaming.
   * - ``cml_data``
     - Data-op queue, two beat banks with SECDED per 64-bit word and a read latency of 3,
       fill beat writes, read-modify-write, poisoning, victim reads to the WBQ, 6-beat R
       output buffer. Contains ``cml_data_early``, the four places for early bursts and the
       order of bursts on R.
   * - ``cml_wbq``
     - 16-entry write-back buffer, line CAM, pins, same-line ordering, AXI4 write master.
   * - ``cml_blp``
     - 256-bit bank tracker with its set, clear and sweep sources and the outgoing hint.
       Contains ``cml_blp_sweep``, the sweep timer and pointer. ``cml_bank_hash`` is the XOR
       hash used for every bank ID.
   * - ``cml_csr``
     - APB registers, error log and interrupt. Contains ``cml_csr_maint``, the maintenance
       sequencer, and ``cml_csr_bank``, the CTRL, SWEEP and hash-mask registers.

Tag pipeline
------------

Passes start only on even cycles. The tag pipeline keeps its own cycle parity, cleared by
reset. A normal pass takes a two-cycle beat, and a long pass takes four. The two-cycle beat
lets a single-port macro do a read at I and a write at W (always odd) for every pass, and it
matches the slave port, which moves one line per two cycles.

.. list-table::
   :header-rows: 1
   :widths: 10 12 12 66

   * - Stage
     - Normal
     - Long
     - Work
   * - I
     - 0
     - 0
     - Pass taken from ``cml_req_in``. Tag row and replacement row read.
   * - T1
     - 1
     - 1
     - SECDED decode of 16 tag entries, tag compare, MSHR and WBQ CAM lookups, reserved-way
       mask, RRIP victim, read-miss notice for the ID hold, WBQ pin. Lanes on ways 0 to 3.
   * - T2
     - 2
     - 2
     - Decision of a normal pass. Lanes on ways 4 to 7.
   * - S3
     - --
     - 3
     - Lanes on ways 8 to 11.
   * - S4
     - --
     - 4
     - Lanes on ways 12 to 15. Decision of a long pass.
   * - W
     - 3
     - 5
     - Rows written back if changed. B, data ops, MSHR allocate or attach, WBQ allocate,
       tracker set and outgoing hint, maintenance result.

A pass is long when it allocates and its set holds a DIRTY unreserved way, when the search is
disabled and its RRIP victim is DIRTY, or when it is a maintenance step. The pipeline knows
this at T1 and keeps the issue slot closed in cycle 2, so the next pass starts at cycle 4 at
the earliest. At most two passes are ever past I and not yet past W.

We read and write the rows whole. The tag row holds 16 entries (tag, state and SECDED each)
and the replacement row holds 16 RRPVs and the MRU way. The macros need no write mask.

After reset the pipeline writes every set with all ways INVALID (good check bits), every RRPV
3 and MRU 0, one set per cycle. ``o_init_done`` rises after the last set, and the issue slot
stays closed until then.

Issue, holds and credits
------------------------

``cml_req_in`` takes its sources in round robin: the AR queue head, the ID wait buffer head,
the AW queue head once its W data is complete, and the maintenance sequencer. It may pick the
candidate in the odd cycle and register it, and it checks the holds in the even cycle. A pass
is issued only when it can finish, and it is never rejected or replayed after issue.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Hold
     - Condition
   * - Set conflict
     - The candidate's set matches a busy slot (a pass issued earlier that has not finished
       its W cycle), or the set an MSHR is streaming its completion into.
   * - Read ID
     - Reads only (supported and unsupported). The pending-miss bit of the ARID is set. The bit
       is set at T1 of a read that misses or attaches to an MSHR and cleared when the MSHR
       queues that read's op, or commits its early burst (see Early return of read misses). A held read moves to the 4-entry ID wait buffer, and a read whose
       ID already has an entry there joins it, so the AR queue keeps moving.
   * - Merge full
     - Reads and writes. The line's MSHR holds five requests.
   * - Set full
     - Reads and writes. All 16 ways of the set are reserved.
   * - Credits
     - With *busy* the number of busy slots: a free MSHR count of at least *busy* + 1 for reads
       and partial writes, a free WBQ count of at least *busy* + 1 for every request and
       maintenance pass, a free data-op queue count of at least 2 x *busy* + 3 for every pass
       (one slot spare for an MSHR op in the same cycle), and a B queue slot for writes.

The free counts from ``cml_mshr``, ``cml_wbq`` and ``cml_data`` are registered and include
every allocation made in an earlier cycle. Counting the busy passes against them is what lets
a pass take its resources at W without a reservation handshake.

Tracker check
~~~~~~~~~~~~~

The merge-full and set-full holds come from ``cml_mshr``, which compares the candidate's line
with its 32 trackers. We keep that compare off the path between the two units: the line
leaves the candidate register, and ``cml_mshr`` registers its answer. The answer in a cycle
is therefore the one for the line of the previous cycle, and a candidate is checked only
after a full cycle in the register. The candidate register is loaded whenever it is empty or
its candidate leaves, in either cycle parity. A candidate loaded in the cycle its predecessor
issues is checked two cycles later, so every source shows the entry behind its candidate, and
the pick takes that entry in the cycle the candidate issues:

- The AR and AW queues each keep their head in a register in front of a FIFO, and the write
  data buffer keeps its oldest burst the same way. The write behind the AW head takes the
  burst behind the oldest, because AW and W bursts pair in order.
- The ID wait buffer offers its oldest ready entry other than the candidate. The buffer
  closes up behind the issuing entry, so an entry above it is loaded with its index minus
  one. Entries of one ID share a pending bit, so this entry is the candidate's next of its ID
  or an older entry of another ID.
- ``cml_req_in`` takes each maintenance step into a one-entry register, and the sequencer's
  next offer stands behind it. An offer into an empty register is shown to the pick in the
  same cycle, so a step waits no longer than it would without the register.

A single source therefore issues every two cycles, as reads and writes interleaved do.
An AR head that is the candidate is not diverted to the ID wait buffer before its check cycle.

The answer must count the trackers exactly as the state of the check cycle holds them. These
events land at the end of the compare cycle, and ``cml_mshr`` folds each one into the
registered answer:

- An allocation at W (always an odd cycle). The next pass on its set can be checked in the
  following even cycle, because the pass is no longer busy there. Its way is added to the
  set's reserved mask when its set is the candidate's, so no set takes a seventeenth tracker.
  A new tracker holds one request and never makes a line merge-full.
- An attach at W. A tracker of the candidate's line that goes from four to five requests
  counts as full, so no list overflows its four secondary places.
- A tracker that finishes. Its line and way no longer count, as in the state after it.

No two trackers can hold one line, because a pass of the same set is held while another is
busy and the T1 lookup sees every allocation. The simulation assertion ``a_check_answer``
compares the registered answer with the compare on the present state whenever the line did
not change, and ``cml_mshr_tb`` covers each of the three events.

The tracker check adds no cycle or two cycles to an idle read between the AR handshake and its
pass, depending on the cycle parity at which the request reaches the head.

Writes need no ID hold because every B leaves at W in pass order, and the AW queue issues from
its head only. A read hit is known at T1 and its data op is in pass order from then on, so a
same-ID read behind it can issue in the next even cycle.

Unsupported requests become ``PASS_READ_ERR`` and ``PASS_WRITE_ERR``. They take the same
holds as their kind, so their SLVERR keeps its place among the responses of the ID.

Data array and the data-op queue
--------------------------------

The data array is two beat banks. Bank 0 holds beat 0 of every line and bank 1 beat 1, each
288 bits wide (four 64-bit words, each with 8 SECDED bits). A line op uses the two banks in
consecutive cycles, in burst order, so beats leave in burst order. An op starts only when its
first bank is free, so a WRAP read from beat 1 after an INCR read costs one idle cycle, and so
does any op that needs a bank at step 0 right after a full-line write.

Each beat bank is a ``cml_sram_1p`` with ``READ_LATENCY`` 3, set through the ``RAM_LATENCY``
parameter of ``cml_data``, which is 3 in both builds. The wrapper has three registers on the
access:

- an input stage, in which the address, enable and write enable are copied once per tile row,
  so no flop drives more than one row of macros;
- a one-hot row select, registered once per tile column;
- an output register on the read data.

Step *k* of an op is the *k*-th cycle after it leaves the queue head. A line op reads its
first bank at step 0 and the other at step 1, and the first beat leaves its bank at step 3. A
victim op or a fence retires at step 4. An idle read hit has its first R beat 5 cycles after
the op is pushed.

The WDB read crosses into ``cml_req_in`` and back within one cycle, so ``cml_data`` registers
the answer at its ports, before any logic, and an op sends its WDB index one step before it
uses the data:

- A full-line write reads the WDB at step 0 and writes both banks at step 1. An op that starts
  in the next cycle and needs a bank at step 0 waits one cycle, which also keeps a later read
  of the line behind the write. A write can follow a write in the next cycle.
- A read-modify-write reads the WDB at steps 2 and 3 and merges beat 0 at step 3 and beat 1 at
  step 4.

The first ``make synth`` run of the 2 MiB build had the banks at a read latency of 1 and failed
timing with a worst slack of -4133.7 ps. The path was the fan-out of address and controls into
the 128 data macros of a bank. With the stages ``make synth`` reports a worst slack of +577 ps
before placement, at the slow corner.

The data-op queue holds ``OPQ_DEPTH`` (8) ops in order. It takes every push without a ready:
pipe op 0, pipe op 1 and then the MSHR op, all in one cycle if need be. The credits above keep
it from overflowing.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Op
     - Action
   * - ``OP_READ``
     - Line read to R in burst order, corrected. An uncorrectable or poisoned word makes its
       beat SLVERR.
   * - ``OP_READ_ERR``
     - SLVERR burst with zero data, no array access.
   * - ``OP_WRITE``
     - Full-line write from the WDB with fresh check bits. The WDB entry is then released.
   * - ``OP_RMW``
     - Read, merge the strobed bytes from the WDB, write with fresh check bits. A word only
       partly covered and uncorrectable is stored with ``POISON_FLIP``. Later ops to the line
       wait until the write is done.
   * - ``OP_VICTIM``
     - Both beats read raw (stored check bits, no correction) to a WBQ entry. With an MSHR, its
       retire is reported to that MSHR.
   * - ``OP_FENCE``
     - No access. Its retire is reported to its MSHR.

Fill beats do not go through the queue. They take free bank cycles, with a guarantee against
starvation by ops. An op that enters the queue after a fill beat was accepted sees that beat.

The R output takes whole bursts from two sources, the output buffer and the early bursts of
``cml_data_early``, in the order in which they were committed, so bursts never interleave on
the slave R channel. The output buffer holds 6 beats (``RAM_LATENCY`` + 3), which keeps R busy
under back-to-back read hits while RREADY stays high.

Miss handling
-------------

An allocation happens entirely in the miss pass. The victim is chosen at T1 or S4, a DIRTY
victim is sent to the WBQ, and the tag entry is rewritten with the new tag at W. The way stays
reserved until the MSHR finishes. Reservation lives only in the MSHR, whose set lookup gives
the reserved-way mask, and because an MSHR hit always wins over a tag hit, a reserved way is
never read as a hit.

Each MSHR holds the line, its way, the fill source (memory or a WBQ entry), the fill progress
and up to five waiting requests (the first and four secondaries). A read waits with its ID and
burst shape, and a write waits with its WDB entry.

- Every allocation with an MSHR queues a victim op first: ``OP_VICTIM`` when the old line is
  DIRTY, ``OP_FENCE`` otherwise. Fill beats for the way are written only after that op retires.
  Older ops on the old line (hits queued behind a stalled R channel, MSHR replays, maintenance
  victim reads) are ahead of it in the queue, so a fast fill can never overwrite data they
  still have to read.
- The AR leaves at W with ARID equal to the MSHR index. When the first request is a read that
  starts at beat 1, the AR is a WRAP burst from beat 1, so that beat comes first. A beat that
  arrives before the victim op has retired is held with RREADY low.
- Each R beat is encoded and written straight into its bank of the reserved way, so there is
  no fill buffer. Beats from different fills may interleave.
- A fill from the WBQ uses the same write path. The MSHR waits for the entry's data to land,
  reads both beats (corrected, with per-word poison), and then unpins the entry.
- A response error on a fill poisons all four words of the beat, and an RUSER bit poisons its
  word. The MSHR raises an error event.
- When both beats are in, the MSHR claims the set, waits until no busy pass is on that set,
  then pushes its waiting requests in arrival order, one op per cycle and only when the queue
  has 2 x *busy* + 1 free slots: ``OP_READ`` for a read (releasing its ID hold in the same
  cycle), ``OP_WRITE`` for a full write, ``OP_RMW`` for a partial write. Then it frees itself
  and drops the claim.
- When the first request is a read, its burst is built from the fill beats and is not pushed.
  The other requests are pushed as above, and the last completion step commits the early
  burst, releases its ID hold and frees the MSHR.

A B is sent at W for every write, including one that waits in an MSHR. That is safe because
every later request to the line finds the MSHR and queues behind the write.

Early return of read misses
---------------------------

A read that allocates an MSHR gets its R burst from the fill beats on their way into the array,
from memory or from the WBQ alike. The array sees only the fill writes, and the read saves its
pass through the banks.

- Every fill beat of the first read carries the read's ID, burst shape and MSHR index on the
  fill port (``early_beat_t`` in ``fill_beat_t``). ``cml_data`` copies it into one of four
  places (``EARLY_SLOTS``) of ``cml_data_early`` in the cycle that it takes the beat for the
  bank write, so a place holds the beat after its victim op has retired.
- A place holds both beats of one burst, indexed by line half, so a WBQ fill (beat 0 first)
  and a WRAP fill (beat 1 first) fill it the same way. The burst is sent only when it is whole
  and committed, and RVALID then stays high for both beats.
- The MSHR commits the burst in the completion step that frees it, after its other waiting
  requests have been pushed. The read's ID hold is released in that step, so only one release
  is given per cycle, and the way stops being reserved before the read's first R beat, as the
  interface specification promises.
- A token queue of 16 entries keeps the order of bursts on R. An op that reads to R
  (``OP_READ``, or the first beat of ``OP_READ_ERR``) puts a token in when it starts, and a
  commit puts one in ahead of a start in the same cycle. R sends the head token's burst and
  switches source only after RLAST.
- Every beat of ``OP_READ`` and of ``OP_READ_ERR`` starts only with room for it in the output
  buffer. Array tokens are therefore at most the 6 beats counted against the buffer plus one
  ``OP_READ_ERR`` burst that has started only some of its beats, and with the four places the
  queue never holds more than 11 (``a_order_room``).
- A fill beat with a response error or RUSER poison carries its poison into the place, and the
  beat leaves as SLVERR. The MSHR raises the fill error event once per beat as before, and the
  read raises no data event because it never reads the array.

Order within an ID holds with these rules. An older read of the same ID is either a hit or an
attached or replayed read, whose op entered the queue before the victim op of this MSHR, or an
early read of another MSHR, whose commit released the ID hold that this read waited for. The
queue is in order, so that op started, and put its token in, before the victim op retired.
Every beat of this burst is placed after that retire, and the token follows. A later read of
the ID issues only after the commit, so its token comes later. A fast memory cannot break this,
because the fill write itself waits for the victim op.

A beat of the first read takes a free place, or joins the place that already holds the other
beat. With no free place the beat waits (RREADY low) while at least one place holds a committed
burst, because that burst leaves through R whatever the fills do. When every place holds an
uncommitted burst, the beat does not wait: it is written to the array without a place, the
MSHR clears its early flag, and the read is pushed as ``OP_READ`` like a waiting request.

No fill beat and no burst wait on each other in a cycle:

- R waits only for the slave RREADY. A token exists only for a committed early burst, which
  is whole, or for an array burst, whose beats come from an op that has started.
- So the R buffer drains, ops start, victim ops retire, and a fill beat held for its victim op
  moves on. A fill beat held for a place waits for a committed burst, which drains the same way.
- An uncommitted burst needs its tracker's completion step, which needs its fill beats, no
  busy pass on its set and op queue space. The fill beats behind it never wait for its place,
  because a beat that finds only uncommitted places is replayed instead.

A place is held from the cycle after its first beat is taken until its RLAST: the second beat
comes one cycle later, the completion pick and the commit take the next two cycles, and the
two R beats follow, so 5 cycles when memory sends the beats back to back, no pass is busy on
the set and R is free. Four places carry one burst per two cycles while a place is held for at
most 8 cycles, which leaves 3 cycles of margin. A longer hold (RREADY low, a busy pass on the
set, a gap between the two fill beats) makes later fills wait for a place, which slows the
fills and breaks nothing.

Budget. A clean read miss costs one fill write per bank and a fence op with no bank access, so
misses at one line per two cycles take half of the bank cycles. The replay path is left for
secondary reads, a first read that found no place, and reads that attach after the fill. The
four places each hold two 256-bit beats with an error flag each. ``miss_stream_bandwidth_ids``
measures an idle read miss at 165 ns with 130 ns of memory latency, against 175 ns with the
replay, and ``miss_stream_bandwidth`` measures 27.88 bytes a cycle with random IDs (23.31 with
the replay).

Write-back buffer
-----------------

The WBQ has 16 entries with data in two beat banks, so an eviction writes each beat and later
sends it without a port conflict. An entry's line is written at W of the evicting pass and is
visible to the CAM from the next cycle. The victim op delivers its data a few cycles later.

- The CAM returns only the newest, still forwardable entry of a line. At most one such entry
  holds a line (assertion ``a_one_fwd_per_line``, proved in the WBQ proof), so the index is an
  OR of the matching entries' numbers, not a priority encode. A miss that hits it pins
  the entry at T1. The pin is set at the end of that cycle and a B in the same cycle does not
  free the entry, so the entry is never reused under a fill that still has to read it.
- An entry is freed when its B has returned and it is not pinned.
- An entry's data is never replaced. A second eviction of the same line takes a new entry, the
  older entry stops being forwardable at once, and the new AW waits for the older B.
- AWs leave oldest first with AWID equal to the entry index and full strobes. W data is
  corrected, and a word that stays uncorrectable goes out with its WUSER bit and an error
  event. A B with an error response raises ``ERR_WB_RESP`` and is reported to the maintenance
  sequencer with the entry index.
- ``o_occupied`` and the B reports let the sequencer wait for exactly the entries that were
  occupied when a set/way step or a clean-all walk completed.

Replacement and bank-aware search
---------------------------------

SRRIP uses 2-bit RRPVs, with hit and attach setting 0 and insertion setting 2. The victim is
the lowest invalid unreserved way, or else the lowest unreserved way at RRPV 3 after every way
has been aged by 3 minus the largest unreserved RRPV. The interface specification gives the
exact rule.

The search runs when the RRIP victim is CLEAN, or DIRTY with its bank marked. It looks for a
valid, DIRTY, unreserved, non-MRU way with a clean tag entry and an unmarked bank, highest RRPV
first, then a bank group key other than the last one this slice selected, then the lowest way.
All of the search (lanes, tracker look-up, candidate choice and the last key) is in
``cml_repl_search`` under ``cml_repl``, so its area can be read from the hierarchy.

Four lanes cover four ways per cycle: ways 0 to 3 at T1, 4 to 7 at T2, 8 to 11 at S3 and 12 to
15 at S4. This is why passes that need bank IDs take the four-cycle beat. Only long passes use
the lanes, and a long pass closes the next issue slot, so two passes never need them at once.
Each lane does three things in one cycle:

- hashes one way's tag bits with the eight masks (``cml_bank_hash``) and adds the set hash,
- selects that bank's tracker bit (256:1),
- compares the bank group with the last key.

The set bits are the same for every way of a pass, so one shared hash covers them and each
lane hash covers only the tag bits. The bank of a way is the XOR of the two.

Each lane reads ``i_tracker``, the registered tracker of ``cml_blp``, in its own cycle, so way
*w* sees the tracker as registered at the end of cycle I + *w*/4 (integer division). The search
keeps no copy of the tracker. The interface specification states what a model may predict
from this.

The T1 lanes hash the raw tag bits from the macro in parallel with SECDED, to keep T1 short.
Later lanes take the corrected entries from the decision registers. A way with a nonzero
syndrome is never a candidate, so a raw hash only matters for the RRIP victim or a maintenance
way in ways 0 to 3. When that way holds a corrected tag error, its bank for the tracker test,
the tracker set and ``o_hint_bank`` is the hash of the stored bits. We accept this because it
changes only the victim choice and the hint, never data, and the interface specification
states it.

We keep the per-pass state small:

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Register
     - Bits
     - Contents
   * - ``eligible_r``
     - 16
     - Ways that are valid, DIRTY, error-free, unreserved and not MRU, from T1.
   * - ``search_r``, ``target_dirty_r``
     - 2
     - The pass may move its victim (an allocation with ``SEARCH_DIS`` low at T1 and an RRIP
       victim that is not INVALID), and the RRIP victim is DIRTY.
   * - best candidate
     - 16
     - Valid, RRPV, key bit, way and bank of the best candidate so far.
   * - ``target_marked_r``, ``bank_r``
     - 9
     - Tracker bit and bank of the RRIP victim or the maintenance way, then of the chosen way.
   * - ``key_r``
     - 6
     - Bank group of the last own DIRTY selection, zero after reset.

The choice is folded in every lane cycle. Each lane's candidate gets the score {RRPV, key
differs}, a two-level tree picks the best lane (the lower way wins a tie), and the result is
merged into the running best, which always holds lower ways and so also wins a tie. At S4 the
victim moves when the pass may search, the RRIP victim is CLEAN or its lane found it marked, and
a candidate exists. The move loads the victim and bank registers at the end of S4 together
with the row change that the tag pipeline registers in the same cycle, so W only ever sees the
final victim. SRRIP aging is not touched, and the inserted line gets RRPV 2 and MRU in the
chosen way.

The last key is loaded at W from the victim bank whenever a DIRTY victim is selected. A T1 lane
in that same cycle takes the W bank directly, so every search compares against the key of all
earlier passes.

The longest real search path is in S4: decision register, 4:1 tag select, masked parity over
the tag bits and XOR with the set hash, 256:1 tracker select, score tree, move, victim select,
row change decode.
The T1 path is the same lane work starting from the macro output, without the decode. Because
the T1 and S4 lanes share one set of gates, static timing also reports paths from the T1
inputs (MSHR CAM, reserved ways, RRIP victim) through the move into the row change register.
They cannot occur, because a move is only made in S4, but they are timed like any other path
and no exception is set for them.

Bank tracker
------------

The tracker is 256 flops with seven sources: the own selection and two peer inputs set bits,
four controller inputs clear bits, and the sweep clears one bit every ``INTERVAL`` cycles. A
set wins over a clear of the same bit in one cycle. The own selection comes from W of a pass
with a DIRTY victim. Its bank goes to ``o_hint_bank`` combinationally in the same cycle, and
the bit is set at the end of it. ``o_tracker`` is registered.

Each bank ID is decoded as two one-hot halves, so a tracker bit takes one AND of two lines per
source:

- A set source decodes bank ID bits [7:4] and [3:0] into 16 lines each.
- A controller decodes bits [5:3] and [2:0] of its bank into 8 lines each, and these lines
  reach only the 64 bits of its channel.

The sweep has no decode of its own. When it is due, it drives the decode of its bit's channel
in place of that controller. In a cycle where the controller sends a clear, the sweep waits
with its pointer and counter held, so each wait moves the age bound out by one cycle. Reset
drives every clear line high and blocks the sets, so the tracker flops have no reset term.

The sweep timer and pointer sit in ``cml_blp_sweep``. Its count runs one ahead of the
counter in the interface specification, so the due test is a plain compare of the count with
``INTERVAL``. The module boundary is kept for synthesis. The flow maps each module on its own,
and with the compare inside ``cml_blp``, ABC copied the clear logic of every tracker bit to
shorten the path through the compare.

Maintenance
-----------

Maintenance steps are passes that share the pipeline with requests. Each step names one set
and way. A DIRTY line is sent to the WBQ with ``OP_VICTIM`` and left CLEAN, or INVALID for
clean and invalidate. A set/way operation is one step. A clean-all is a walk over every set and
way.

The sequencer is ``cml_csr_maint``. It offers one step at a time and holds the offer until
``cml_req_in`` accepts it into its step register. A step in that register always issues,
in order, so the sequencer counts it as accepted.

- Accepted steps wait in a four-entry step queue in issue order. Results come back in pass
  order, so the queue head tells which set and way a result belongs to.
- A step that finds its way reserved returns ``retry`` and moves to a four-entry retry queue.
  Retried steps are offered again ahead of new ones.
- A new step is offered only while the two queues together hold fewer than four steps. Any
  accepted step can come back as a retry, and the retry queue must have room for all of them.
- After the last step has its result, the sequencer waits one cycle, because the WBQ entry of
  the last step shows in ``o_occupied`` one cycle after its W. It then records the occupied
  entries and reports the end only when every recorded entry has had its B.

``FAIL`` is kept per operation kind and cleared only by a GO of the same kind. It is set by a B
error on an entry that the operation recorded or that one of its own steps filled.

Budgets
-------

The targets are in the slice interface specification, section Performance targets. This
section shows how the design reaches them.

Read-hit latency, idle slice:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Cycle
     - Step
   * - 0
     - AR handshake
   * - 1 to 2
     - Candidate registered and checked for a cycle, pass issued at the next even cycle (I)
   * - 3 to 5
     - T1 (hit known), T2, W (data op pushed)
   * - 6 to 9
     - Op leaves the queue head, bank 0 read through the input stage, macro and output
       register
   * - 10 to 11
     - Correction, first R beat valid (5 cycles after the push)

The budget is 11 cycles against the 14-cycle target. When the candidate's check cycle falls
on an odd cycle, the pass waits for the next even one, and the read takes 13 cycles.
``rd_hit_latency`` measures 11 cycles in both builds.

R-channel busy: one pass per two cycles and two beats per read give a ceiling of 100%. A WRAP
read from beat 1 after a read that ended in bank 1 costs one cycle. The 90% target leaves
room for those and for fill beats that take bank cycles.

MSHR count: 12.8 GB/s x 150 ns / 64 bytes is 30 lines in flight, so we have 32. An MSHR lives
for the memory latency plus about 8 cycles (I to W, two beats, encode and bank write,
completion). With the AR sent at W, the 32 trackers carry 12.8 GB/s when the memory part of
the miss latency is about 130 ns, which is the specification's 150 ns miss latency.

``miss_stream_bandwidth_ids`` in ``make test`` streams misses with distinct IDs at 130 ns of
memory latency and measures 32.00 bytes a cycle (12.8 GB/s). With the replayed read of each
miss it reached 24.26, because the banks were full.

Data banks: the two banks give one line op per cycle. A clean read miss costs a fill and no
read, since its first read is returned early, so misses at 12.8 GB/s (one line per two cycles)
use half of the banks. A DIRTY miss adds a victim read, and it needs a long pass, so it comes
at most once per four cycles.

WBQ data: an eviction writes two beats and sends two beats. With the data in two beat banks
each bank sees one write and one read per eviction, which fits in a two-cycle pass.

Area: every module that serves only the tracker, the hash and the search is counted against
the 4% target. These are ``cml_blp`` with ``cml_blp_sweep`` (256 tracker flops with seven
sources), ``cml_repl_search`` with its four lane hashes and the set hash (tracker look-ups,
candidate choice and the last key), ``cml_tag_lanes`` (lane selection and the pass length) and
``cml_csr_bank`` (CTRL, SWEEP and the eight hash masks with their write and read-back).
``make synth`` measures 4.82% (986.7 of 20,465.5 um2), so the target is missed, and the known
issues list the miss.

Clock: 2.5 ns. The deepest planned paths are a lane (raw tag bits, masked parity, 256:1
select, key compare) and the 32-entry MSHR CAM with the reserved-way mask, both at T1. The
first synthesis found a deeper path in the data array, which the registered macro access
removed (see Data array and the data-op queue). With it, ``make synth`` reports a worst
slack of +586 ps before placement, at the slow corner.

Unit interfaces
---------------

Every interface below is one cycle, valid-qualified and without a ready unless a ready is
listed. A CAM answer is combinational in the cycle of its lookup and comes from registered
state.

Issue (``cml_req_in`` and ``cml_tag_pipe``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Signals
     - From
     - Meaning
   * - ``slot_free``
     - tag pipe
     - High in an even cycle when initialization is done and no long pass closes the slot.
       From registers only.
   * - ``pass_valid``, ``pass``
     - req_in
     - The pass (``pass_t``). Taken when valid and ``slot_free``.
   * - ``busy_valid``, ``busy_set``
     - tag pipe
     - One slot per pass issued in an earlier cycle that has not finished W. Registered.
   * - ``mshr_check_line``, ``mshr_merge_full``, ``mshr_set_full``
     - req_in, MSHR
     - Merge-full and set-full answer for the candidate line, from registered state.
   * - ``rd_miss_valid``, ``rd_miss_id``
     - tag pipe
     - T1 of a read that does not hit a valid unreserved way. Sets the pending-miss bit.
   * - ``id_release_valid``, ``id_release_id``
     - MSHR
     - The MSHR queued a waiting read. Clears the pending-miss bit.
   * - ``mshr_free``, ``wbq_free``, ``opq_free``
     - MSHR, WBQ, data
     - Registered free counts.
   * - ``b_valid``, ``b_id``, ``b_resp``
     - tag pipe
     - B at W for every write, OKAY or SLVERR, in pass order.
   * - ``maint_valid``, ``maint``, ``maint_accept``
     - csr, req_in
     - Maintenance step request, accepted into the step register of ``cml_req_in``. The
       step's pass issues in that cycle or later.

Lookup, allocation and attach (``cml_tag_pipe``, ``cml_mshr``, ``cml_wbq``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Signals
     - When
     - Meaning
   * - ``mshr_cam_line``, ``mshr_cam_hit``, ``mshr_cam_idx``, ``mshr_cam_way``,
       ``mshr_resv_mask``
     - T1
     - MSHR lookup of the pass line and the reserved ways of its set.
   * - ``wbq_cam_line``, ``wbq_cam_hit``, ``wbq_cam_idx``
     - T1
     - Newest forwardable WBQ entry of the line. Its data may not have landed.
   * - ``wbq_pin_valid``, ``wbq_pin_idx``
     - T1
     - Read or partial write that misses tags and MSHRs and hits the WBQ. Pin set at the end of
       the cycle, ahead of a B in the same cycle.
   * - ``mshr_alloc_valid``, ``mshr_alloc``
     - W
     - New MSHR (line, way, fill source, first request) at ``mshr_alloc_idx``, the lowest free.
   * - ``mshr_attach_valid``, ``mshr_attach_idx``, ``mshr_attach_req``
     - W
     - Request added to an MSHR's waiting list.
   * - ``wbq_alloc_valid``, ``wbq_alloc_line``
     - W
     - DIRTY victim or maintenance write-back into entry ``wbq_alloc_idx``.
   * - ``track_set_valid``, ``track_set_bank``
     - W
     - Bank of every DIRTY victim, to the tracker and the outgoing hint.
   * - ``maint_done_valid``, ``maint_result``
     - W
     - End of a maintenance step: wrote back, or retry on a reserved way.

Data path (``cml_data``, ``cml_mshr``, ``cml_wbq``, ``cml_req_in``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Signals
     - From
     - Meaning
   * - ``pipe_op_valid[1:0]``, ``pipe_op[1:0]``
     - tag pipe
     - Ops at W. Op 0 enters before op 1, and op 1 comes only with op 0.
   * - ``mshr_op_valid``, ``mshr_op``
     - MSHR
     - Completion op, after the pipe ops of the same cycle.
   * - ``fill_valid``, ``fill``, ``fill_ready``
     - MSHR
     - Fill beat write with per-word poison, and the early read it belongs to, if any. Ready
       from the data unit, combinational from the beat.
   * - ``fill_early_taken``
     - data
     - With a fill handshake of an early beat: the beat has a place. Low means the read is
       replayed.
   * - ``early_commit_valid``, ``early_commit_idx``
     - MSHR
     - Early burst of that MSHR committed to R, in the step that frees the MSHR.
   * - ``vop_retire_valid``, ``vop_retire_idx``
     - data
     - Victim op or fence of an MSHR retired. Fill writes for that MSHR may start.
   * - ``wdb_rd_idx``, ``wdb_rd_data``, ``wdb_rd_mask``, ``wdb_release_*``
     - data, req_in
     - Combinational WDB read, registered by the data unit, and release after a write or
       read-modify-write.
   * - ``evict_valid``, ``evict_idx``, ``evict_beat``, ``evict_data``
     - data
     - Raw victim beats to a WBQ entry. Always accepted.
   * - ``wbq_landed``
     - WBQ
     - Both beats of an entry written.
   * - ``fwd_valid``, ``fwd_idx``, ``fwd_beat``, ``fwd_ready``
     - MSHR, WBQ
     - Forward read request, granted in the same cycle.
   * - ``fwd_rvalid``, ``fwd_rdata``, ``fwd_rpoison``
     - WBQ
     - Corrected forward data one cycle after the grant.
   * - ``unpin_valid``, ``unpin_idx``
     - MSHR
     - Both forward beats read.
   * - ``stream_valid``, ``stream_set``
     - MSHR
     - Set claimed by a completing MSHR. Registered.

Configuration, maintenance and errors (``cml_csr``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Signals
     - From
     - Meaning
   * - ``search_disable``, ``hash_mask``, ``sweep_interval``
     - csr
     - Register values.
   * - ``wbq_occupied``, ``wbq_b_done_valid``, ``wbq_b_done_idx``, ``wbq_b_done_err``
     - WBQ
     - Occupied entries and each B with its error flag.
   * - ``err[3:0]``
     - tag pipe, data, MSHR, WBQ
     - One-cycle error events (``err_event_t``) in that source order.
   * - ``init_done``
     - tag pipe
     - Registered. Holds off the slave port and APB.

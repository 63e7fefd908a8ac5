Hillstar-FH architecture
========================

Hillstar-FH is built around one shared page buffer. Uplink, every CPRI port
writes the IQ data block of each received basic frame (BF) into a ring of its
own in the buffer, and each flow's containers are gathered out of that ring
into an eCPRI message once the message's last BF is in. Downlink, checked
eCPRI messages are written into per-flow rings addressed by target BF, and
the playout rebuilds every port's BF from those rings two BFs before it is
sent. The external behaviour is specified in ``interface.rst``.

.. code-block:: text

   CPRI RX x4 -> rx_framer x4 -----------------------------+ (IQ rows)
                                                          v
   MAC TX <- ul_packetizer <- ul_demapper (2 lanes) <- page_buffer
                  ^  tx_scheduler                     ^    |
   MAC RX -> rx_parser -------------------(DL rows)---+    |
                                                           v
   CPRI TX x4 <- tx_mapper x4 <- dl_frame_buffer <- playout (2 lanes)
   APB <-> regs (formats, tables, counters)     timing <- radio frame pulse

Clock and time
--------------

One clock runs at 334.08 MHz, so a BF is exactly 87 cycles, a hyperframe
22,272 and a radio frame 3,340,800. ``hfh_timing`` keeps local time from the
radio frame pulse and derives each transmit port's BF numbering from the
port's offset register. Every unit works in BF positions (radio frame number
bits 7:0, Z, X) and compares them as signed distances, which needs only
multiplies by constants.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Job
   * - CPRI receive framer (x4)
     - ``hfh_cpri_rx_framer``
     - beat intake, Z and X continuity, control word split, radio frame
       number decode and prediction, row assembly into the port's uplink
       ring, a good bit per ring BF, overrun protection
   * - Transmit scheduler
     - ``hfh_tx_scheduler``
     - per-flow heads in a 64 x 64 head RAM and a 64 x 46 mailbox, BF-done
       events queued per port and walked over the port's flows one per
       cycle, earliest deadline first at one pick per cycle through a
       pipelined tree, drops of messages over bad or overwritten BFs,
       sequence numbers, groups after a discontinuity
   * - Container demapper
     - ``hfh_ul_demapper``
     - pieces of at most 256 bits cut from each BF's container, two lanes
       reading pool rows, an in-order appender, ring protection until read
   * - Compressor (``HFH_COMPRESSION``)
     - ``hfh_bfp_compress``
     - 12-sample blocks on the demapper's message stream, one or two blocks
       per cycle
   * - Uplink packetizer
     - ``hfh_ul_packetizer``
     - Ethernet, eCPRI and message headers, C-bit concatenation,
       4-byte alignment and 46-octet padding, byte realignment onto the
       256-bit stream, ``DEADLINE`` as the MAC takes each message's first
       byte
   * - Page buffer
     - ``hfh_page_buffer``
     - 32 SRAM macros in 16 banks with per-client queues, the downlink page
       map, free list, valid bits, release sweep and flushes
   * - Receive parser
     - ``hfh_rx_parser``
     - ingress FIFO, frame checks, the concatenation walk, every message
       check, byte-packed ring writes, the commit list
   * - Playout, frame buffer and mappers
     - ``hfh_dl_transmit``
     - the playout's table walk and two read lanes, the in-order
       decompression stage (``HFH_COMPRESSION``), the two-bank downlink
       frame buffer, and the four transmit mappers that insert control words
   * - Control-word tunnel (``HFH_CW_TUNNEL``)
     - ``hfh_cw_tunnel``
     - uplink staging of the selected control words per hyperframe
       quarter, control-word messages through the scheduler and demapper,
       downlink checks, storage by port and X, and the word for every
       transmitted BF
   * - Registers
     - ``hfh_regs``
     - APB, flow formats, shadowed container tables with their check,
       counters in RAM, status and interrupt

Uplink scheduling
-----------------

The scheduler keeps each flow's next head in a head RAM, and the heads that
the walker places in a mailbox RAM. On every BF-done event the walker visits
the flows of that port and marks a head due once its last BF has arrived.

Each port counts its breaks (X, Z or BF count jumps and radio frame number
changes) in 7 bits, and writes the first BF after every break into its own
64-entry break RAM at that count. A head carries the count of its numbering.
When a pick finds that the port has broken since, it reads the next break and
either decides the head or passes over a head that the break cuts, then goes
on at the first aligned group after the break. A flow thus steps through any
number of breaks, one pick each, and decides every complete group in BF order.

The walker's step waits one cycle for ``BUDGET`` from the walk port of the
format file. A pick requests the flow's format with its selection and gets it
with the head at stage 1, and requests the offset and mapped bit of the
head's table copy at stage 2 and gets them at stage 3. The pick carries them
with the port's option and ring, so nothing downstream reads the flow or port
registers again.

A pick protects its BFs from the cycle it is resolved. The framer checks
every BF it begins against the oldest first BF per port of the scheduler and
of the demapper. The scheduler's is taken over its four queue places, the
last two picks taken by the demapper (whose own output shows a taken pick two
cycles late) and the pick resolved in the cycle, which joins last because it
is the latest signal. Protected BFs of one port lie within the protection
limit L of each other (R - 2, R - 4 at option 1), so 7-bit differences order
them. The resolve judges a head overwritten when the framer has begun a BF
more than L after it, from the framer's registered next BF count. The
decision and the framer's check therefore agree in every cycle, and a pick
that passes is never overwritten.

To keep every waiting flow within the 64 entries, a due head is marked stale
once its first BF lies more than L behind the port's newest BF. The framer
has then begun a BF past the limit, so the pick would drop the head anyway.
While the pick queue is full only stale heads are eligible. Their picks are
counted ``DROPPED`` and take no queue place, so a waiting head stays within
about R BFs, and so within 64 breaks, of the port's newest BF.

The packetizer judges ``DEADLINE``. Each IQ message leaves a tag (flow, wide
deadline and the stream beat of its first byte) in a 128-entry RAM, and the
tag is judged once the MAC has taken that beat, against the scheduler's BF
tick of the cycle the beat was taken. Frames start on a beat, so the builder
knows each header's beat from the lengths of the frames before it. A beat
carries at most two first bytes and tags are judged one per cycle, so with at
most 128 tags a tag waits about 64 cycles, less than a BF, and only the tick
before the last change needs keeping (a checker asserts it). The scheduler
widens the 9-bit deadline to 16 bits at the pick, taking a slack of up to 256
ticks as ahead and more as overdue. The 128 tags cap the IQ messages between header and MAC, which is
twice the 64 of a frame, so a whole frame can always be sent.

A framer whose port is enabled again waits until neither the scheduler nor
the demapper protects a BF of the port, because those picks count BFs of the
numbering before the disable. The picks carry the port's option and ring, so
the demapper reads them with the layout they were received in.

Page buffer
-----------

The buffer holds 2 Mbit in 32 ``fakeram7_256x256`` macros, grouped in 16
banks of two. There are 1,024 pages of 256 bytes, each 8 rows of 32 bytes.
Row r of page p lives in bank 8(p mod 2) + r, so consecutive rows of a page
and the same row of consecutive pages fall in different banks. Each bank serves
one access per cycle from per-client queues with a fixed priority, and every
client gets its read data back in request order.

The uplink rings are fixed regions set by register. The rest of the pages
form the downlink pool. A downlink flow's ring of 256 BFs maps through its
region of the 2,048-entry page map, pages are allocated on first write and
freed by the release sweep once the playout has read past them. We chose
per-flow page maps and per-port rings over per-flow linked lists because a
linked list cannot place an early or reordered message without walking it,
and per-flow uplink lists would leave partly filled pages that the budget
below cannot afford.

Only the parser writes partial rows, so one read-modify-write pipeline serves
all banks. The row is read, merged two cycles after the grant and written back
in the next cycle, when its bank takes no other grant. A bank registers only
its request, row address and write source, and takes the data from the
granted client's queue slot in the following cycle. Writes of one client land
in order. Writes of two clients to one row land in grant order, which is safe
because the rings never overlap (a checker asserts it).

The framer and demapper queues hold two requests and the playout and parser
queues four, because their page lookup takes two cycles and the queue counts
the requests still in lookup. The parser's row data enters its queue slot when
the write is taken, and only the row index waits for the lookup. The release
sweep passes the valid banks a bit range rather than a 64-bit mask. A flush
clears the whole word anyway, so it gets the old word back and picks the lost
messages out of it itself.

The page map holds 16 entries per word, three ``fakeregfile_128x64`` per copy.
Each playout lane keeps its own copy because the lanes translate up to one row
each per cycle (up to 174 in a BF), against one read per cycle from a copy.
The master copy serves parser writes, sweep frees and flushes. The free list
holds four pages per word in two macros, and every push writes a whole word,
so no write mask is needed. The release sweep keeps its cursors in a 64-word
RAM. The pool initializes in 222 cycles.

Compressor
----------

The compressor sits on the demapper's message stream. Descriptors pass
through one register unchanged, and a four-entry queue keeps each message's
format for the data path. Beats of compressed messages join a 768-bit buffer.
From it one block of 24w bits goes to a lane per cycle, or two when w and M
are both at most 10, because only then can a beat carry more than one block.
A lane unpacks the block, finds each value's exponent, takes the maximum and
adds the rounding bias, then shifts and packs the mantissas, one stage each.

Packed blocks join a three-beat accumulator. Every message ends on a beat
boundary there, and each 256-bit slot keeps the byte count of a final beat. A
two-entry output FIFO keeps the packetizer's ready away from the lane enables.
Uncompressed beats enter the accumulator once the lanes are empty. The
compressor takes one input beat per cycle whenever M < w. With M ≥ w the
compressed stream is longer than its input, so the one output beat per cycle
is the limit (0.955 input beats per cycle at w = M = 8, unit test
``rate_equal``).

Playout and decompression
-------------------------

The playout walks each port's table entries and cuts every container into
row pieces for its two lanes. The lanes keep their read data in register-file
macros rather than flops. The frame buffer gives each port three fixed slots
of 25 rows (300 rows in two banks of 150), so a port's option change never
moves another port's BFs. A BF starts in either bank, chosen when the BF two
before it starts, so that each row's bank comes up in the mapper's read turn
just before the row is due and two prefetched rows per mapper are enough.

In builds with compression the walker finds the block, the sample position
and the exponent of each compressed container, and the cutter caps a piece so
that it never expands to more than 256 bits. An in-order stage after the
lanes (``hfh_playout_expand``) carries split samples, exponent bytes and the
current exponent from piece to piece, with one decompressor per lane of up to
16 samples a cycle. A BF that starts inside a block takes the exponent that
the flow's previous BF left in a per-flow table. This table stays in flops
because two pieces can write it in one cycle. Without a previous BF, the BF
starts at the block's exponent byte and skips the samples before its own.

Rows read per BF grow with 2M per sample while the block count does not depend
on M, so the playout's worst case is the largest M. With M at most w a
compressed flow reads at most a little more than an uncompressed one (about
115 row reads per BF at 96 units, w = M = 9, unit test
``compressed_budget_matched``). With M above w the data can reach twice the
uncompressed size, and at M = 16 on w = 9 flows the playout falls behind
(unit test ``compressed_budget``, a known failure).

Control-word tunnel
-------------------

A control-word message covers one quarter of a hyperframe (64 BFs, one Xs),
so one message per port carries every selected subchannel of that quarter,
at most 63 words of up to 16 bytes, and every message of a port has the same
size. A quarter is the natural unit because the selection is made by Ns and
Xs and a message per BF would carry a single word.

Uplink, the framer hands word 0 of every BF to the tunnel, which writes the
selected words into staging and learns from the framer's BF-done events
whether the quarter was received whole and good. A due message is offered to
the scheduler, which picks it only when no IQ message is due and the line is
almost idle, so control-word traffic fills the line only where IQ leaves
room. The demapper raises ``dm_sch_idle`` while no accepted pick is still to
leave it, and the packetizer raises ``pk_sch_room`` while it holds fewer than
32 beats not yet taken by the MAC, counting the beats that the data inside
the compressor can still make (``cp_pk_held_beats``). The pick goes down the
normal message path, and the demapper fetches its data from the tunnel
instead of the pool, so IQ and control-word messages keep one order and
concatenate in one frame. Staging holds two messages per port (4 x 2 x 64
words of 128 bits, 64 kbit). A message that is still waiting when its port's
next quarter begins is dropped and counted, which is exactly the case the
review found (row 9 of ``design_review.rst``): at 96 units IQ leaves about
39 bytes per BF, and all subchannels of four option-9 ports need about
64 bytes per BF.

Downlink, the parser forwards control-word messages to the tunnel, which
checks them like IQ messages against its own per-port position and commits
them at the end of a good frame. Words are stored by port and X, one
hyperframe per port (4 x 256 words of 128 bits, 128 kbit), so the mapper's
word for a BF is one read, and a quarter's slot is free again once the
quarter has been prepared. A window of one hyperframe accepts a message from
192 to 256 BFs ahead of its quarter, more than the IQ window of 150 BFs.

Downlink ring protocol
----------------------

The parser checks a message against the play position (late), the swept
position (early) and the valid bit (duplicate), writes it, and commits it at
the end of a good frame in one atomic step that rechecks lateness and sets
the valid bit. The playout reads the valid bit before any data. The release
sweep frees page slots only behind the release position, which trails the
last completed read, and the early limit is measured from the position the
sweep has finished, so a message of the next lap can never be written into a
page that is about to be freed.

The protocol was model-checked in Murphi (``model/dl_ring.m``, run by
``make model``) at two flows on one port, four pages and a four-slot ring of
two messages per page. It checks page conservation, that no page is mapped
twice, that every valid bit stands for its message's data in a mapped page,
and that the playout never reads another message's data. It explores 605,124
states in about 75 seconds on two threads. Two variants replay the
counterexamples that fixed the rules:

- Measuring the early limit from the play position lets a message of the next
  lap be written into a page that a bad frame left mapped, and the sweep then
  frees that page under the committed message.
- Sweeping behind the play position instead of the release position frees a
  page while a lane is still reading it.

The model leaves out the bank queues, the read-modify-write of shared rows,
the sequence window and the table walk. Its positions wrap at two laps, so it
requires a written message to commit or drop before the playout is two BFs
past it. The RTL compares positions over 256 radio frames, where the commit
delay is far shorter.

Budgets
-------

The figures below are for the full 96 units, 64 flows each way, N = 8 and
uniform 180-bit containers.

.. list-table::
   :header-rows: 1

   * - Item
     - Worst case
     - Capacity
   * - Scheduler event walk per BF
     - 64 flow steps and one start cycle per port event, 68 cycles
     - 87 cycles
   * - Demapper pieces per 8 BFs
     - at most 872, two per cycle, 436 cycles
     - 696 cycles
   * - Playout pieces per BF
     - at most 109, two per cycle, 55 cycles
     - 87 cycles
   * - Pool accesses per BF
     - under 500
     - 16 banks x 87 = 1,392
   * - Uplink Ethernet
     - 12,708 bytes per 2.083 us = 48.8 Gb/s
     - 50 Gb/s
   * - Uplink control words, every subchannel of four option-9 ports
     - 4 x 1,020 bytes per 64 BFs, about 64 bytes per BF
     - about 39 bytes per BF left by IQ, so most are dropped and counted
   * - Tunnel staging and storage
     - uplink 4 x 2 x 64 words, downlink 4 x 256 words, 128 bits each
     - 64 kbit and 128 kbit of macros
   * - Downlink pages
     - 13 pages per flow, 832
     - 1,024 - U
   * - Uplink pages
     - R = 24 BFs x 1,440 bytes = 135 pages
     - U = 135
   * - Pool in all
     - 967 in the worst phase
     - 1,024

Area
----

Per-flow state sits in RAM wherever its access rate allows: the scheduler's
heads and breaks, the parser's sequence numbers, the sweep cursors, the
demapper's held messages and lane rows, the playout lanes' read data and the
packed page map and free list. The parser's window runs and the playout's
per-flow exponent table stay in flops, because a flow disable clears every
flow at once or because two pieces can write one flow in a cycle.

Most flops of the receive framers, and a third of the page buffer's, hold
uplink rows on their way to the banks. Each framer keeps four rows in its FIFO and one in
assembly, and has two more in its page buffer queue. We checked that depth
against the worst case we could construct in a cycle-level estimate of the
bank arbitration: four ports at one option with BF-aligned beats back to back,
rings on the same bank phase, and read-modify-write write-backs on top. The
lowest-priority framer then holds up to six rows, so the depth was kept.
Handing the FIFO head straight to the banks saves no rows, because a taken row
must stay in its slot for the cycle after the grant. The framer places a beat
into its row in the cycle it tracks it, so it keeps no second copy of the beat.

.. list-table:: Flops of the minimal build (Yosys count by instance)
   :header-rows: 1

   * - Part
     - Flops
   * - Page buffer in all
     - 6,363
   * - Framer queues, four of two rows
     - 2,176
   * - Parser queue, four rows with their byte enables
     - 1,228
   * - Read-modify-write pipeline
     - 572
   * - Release sweep, flush, valid bits and page map
     - 1,811
   * - Receive framer, each of four
     - 1,874
   * - Its row FIFO of four rows
     - 1,076

In ``make synth`` of the minimal build the page buffer takes 15,275 um2 of
standard cells and the four framers 7,063 um2.

Three groups of configuration remain in flops in the register block and are
read by flow ID in several units: the flow formats (about 7,550 of the
block's 15,262 flops), the resolved downlink table (2,432 flops) and the
uplink flow offsets (1,664 flops, with 128 mapped bits). The scheduler hands
the flow format to the demapper, compressor and packetizer with each pick,
and the parser and the playout read the fields they need once per pipeline.
What the remaining readers need decides how far each group can move into
register-file macros:

- The downlink table is read one entry per cycle by the playout walker. One
  128-entry register file would hold both copies if the walker issued its
  index a cycle earlier, and the table check writes only the inactive copy.
- The uplink offsets are read once per pick by the scheduler's offset read
  port, which one 128-entry register file serves.
- Of the uplink formats, the scheduler needs enable, port and log2 N of all
  64 flows every cycle (384 flops stay). The other 27 bits per flow are read
  at most twice a cycle.
- Of the downlink formats, enable and port of every flow are read in
  parallel (192 flops stay) and the page buffer reads ``MAP_BASE`` up to
  three times a cycle. The rest is one read per cycle per reader, which about
  four 64 x 64 register files could serve in place of about 4,000 flops.

Each of these needs a read port and a cycle of latency in another unit, so
they are not done, and the minimal build misses its standard-cell budget
(figures in the README, ``make synth``).

The smaller cuts of this release are in the parser (a 12-beat writer queue
and a one-beat walker, 12,081 to 10,533 flops), the downlink transmit side
(two prefetched rows per mapper, no decompression fields in the minimal
build's playout FIFOs, a two-entry walker queue and no second merger write
register, 8,954 to 6,281 flops), the page buffer and framers (above), and the
register block's event inputs (205 flops).

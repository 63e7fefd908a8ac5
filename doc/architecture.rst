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
       downlink checks, storage by port and quarter, and the word for every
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

The scheduler is built from four units around its flow flags. The walker
(``hfh_tx_scheduler_walker``) steps over the flows of each BF-done event, the
selection tree (``hfh_tx_scheduler_select``) picks the earliest deadline, the
pick pipeline (``hfh_tx_scheduler_pick``) holds the head, mailbox and break
RAMs and the three stages up to the decision, and the queue
(``hfh_tx_scheduler_queue``) holds the control-word picks, the four-place
pick queue and the ring protection. The flow flags, the walk step and the
port tracking stay in ``hfh_tx_scheduler``.

Control-word picks come last. One is made only in a cycle where no IQ flow
is due, becoming due, selected or in the pick pipeline, so it never meets a
resolve, and only with line room. It also needs an empty queue and an idle
demapper, or an IQ pick as the newest queue entry, which it then follows
into that message's frame (see `Control-word tunnel`_). It never goes
behind another waiting control-word pick, so at most one joins each IQ
pick.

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

The page buffer takes a flow's enable, port and log2 N and its ``MAP_BASE``
from broadcasts of the register block, because the two playout lanes and the
parser translate up to three rows a cycle. The release sweep and the flush read
the rest of a flow's format from their own read ports of the register block's
format file, with the data in the cycle after the request. The sweep reads the
format of the flow it computes next in every cycle. A format read while the
flow was disabled may be stale, so that flow is skipped for the pass, and its
cursor starts when the next pass finds it enabled. A flush reads the format of
a busy flow only, whose format registers are locked, and spends one cycle more
per flow on the read.

The page map holds 16 entries per word, three ``fakeregfile_128x64`` per copy.
Each playout lane keeps its own copy because the lanes translate up to one row
each per cycle (up to 174 in a BF), against one read per cycle from a copy.
The master copy serves parser writes, sweep frees and flushes. The free list
holds four pages per word in two macros, and every push writes a whole word,
so no write mask is needed. The release sweep keeps its cursors in a 64-word
RAM. The pool initializes in 222 cycles.

Receive parser
--------------

The parser is a chain of short pipelines with a handshake between each:

- The ingress FIFO holds 64 beats (2,048 bytes) in register files and drives
  ``hfh_mac_rx_tready`` from its fill level.
- The frame checks filter the Ethernet header and shift the data field to lane
  0 of the beat.
- The walker finds the message headers of the concatenation chain at one per
  cycle and hands the beats on to the writer unchanged.
- The message checks run in five stages and ask the page buffer for the valid
  bit of every message that passes them.
- The writer cuts ring rows out of the beats, one row per cycle, and streams
  control-word messages to the tunnel.
- The commit list keeps the outcome of each message of a frame and commits
  them once the frame's rows are written.

The message checks read the flow's format from their own port of the
register block's format file as the descriptor enters stage 1, and again in
every cycle that the descriptor waits there, since the file returns data for
one cycle only. Enable, port and log2 N come from the broadcast. The commit
stage reads ``SEQ_WINDOW`` in the same way for the entry it decides next.

The writer keeps 12 beats, enough to cover the check latency when 32-byte
messages arrive at line rate. It releases a beat only once the checked
messages show that no row needs it. Once no further message of the frame can
enter the commit list (the chain has ended or 64 messages are listed), the
walker passes on no beat after the data of the last listed message except the
frame's last beat. Padding and excess messages of any length therefore never
fill the writer's queue, which would otherwise wait for an end of frame that
the walker could not reach. Rows are cut from the three oldest beats only,
so four beats sit in flops and the other eight wait in a register file that is
read one beat ahead of the pops. The rates of these steps and the backlog that
they leave in the MAC are given in ``interface.rst`` (section "Receive
rate").

Compressor
----------

The compressor sits on the demapper's message stream. Descriptors pass
through one register unchanged, and a four-entry queue keeps each message's
format for the data path. Beats of compressed messages join a 736-bit buffer,
which holds one block of w = 20 (480 bits) beside a whole beat, so a beat can
be taken in every cycle at any w. From it one block of 24w bits goes to the
single lane per cycle. The lane unpacks the block, finds each value's
exponent, takes the maximum and adds the rounding bias, then shifts and packs
the mantissas, one stage each.

Packed blocks join a three-beat accumulator. Every message ends on a beat
boundary there, and each 256-bit slot keeps the byte count of a final beat. A
two-entry output FIFO keeps the packetizer's ready away from the lane enables.
Uncompressed beats enter the accumulator once the lane is empty.

We sized the compressor to the line rather than to its input. The MAC drains
at most 50 Gb/s, 18.7 bytes per cycle. One block per cycle emits 1 + 3M bytes
(25 to 49) and takes 3w bytes, so for the legal formats (w from 9 to 20, M
from 8 to w - 1) the lane alone would keep the line full. The input is the
limit instead:

- For w of 9 and 10 a block is less than a beat, and the compressor emits at
  least 25 bytes per cycle.
- From w = 11 it takes one input beat per cycle, which is all the demapper
  gives. The line would need more only where (1 + 3M)/(3w) is below 0.585
  (M up to 11 at w = 20, 1.40 beats at w = 20 with M = 8). These formats
  produce less than half the uncompressed bytes, so the load of such flows
  never approaches the line.

The rate tests (``rate_sweep`` over every legal w and M, ``rate_top`` at
M = w - 1, and ``rate_w20m8``) require the input to keep up with the lower of
one beat per cycle and the beats that 18.7 output bytes per cycle take, with
eight cycles for the pipeline.

The compressor reports ``cp_pk_held_beats``, the output beats that the data
inside it can still make, rounded up and saturating at 63. Input bits count
at their own size, which is no less than their compressed size in a legal
format, and each message that ends inside adds one beat for its partial last
beat. The count is registered, so it is an upper bound that lags the input by
one cycle (unit test ``held``).

Playout and decompression
-------------------------

The playout walks each port's table entries and cuts every container into
row pieces for its two lanes. The lanes keep their read data in register-file
macros rather than flops.

The walker holds no flow configuration of its own. It issues one table index
per cycle to the register block's table read port and gets the entry back the
next cycle. The entry's flow then selects the broadcast enable, port and log2 N,
which decide whether the container plays and which message slot it reads, and
the flow's format is read from the downlink format file in the same cycle, for
the cycle after. A table entry therefore takes two cycles more to become a
descriptor than with the configuration in flops, which the walker's credit
covers, and the rate stays one entry per cycle. A flow whose enable is clear
in the cycle of its format read does not play, so a format that the register
block may be rewriting is never used.

Descriptors wait for their valid bits in a 16-entry queue held in two
``fakeregfile_32x46`` macros (three with compression). It replaced an
8-entry queue of about 650 flops, and the depth costs no macro area.

.. list-table:: ``hfh_dl_transmit`` of the minimal build (Yosys and ABC on the slow-corner cells, macros not included)
   :header-rows: 1

   * - Step
     - Flops
     - Cells (um2)
     - Register-file macros
   * - Configuration read from flops by flow ID
     - 7,077
     - 6,829
     - 16 x 128x64, 12 x 32x46
   * - Format and table through read ports
     - 7,105
     - 6,465
     - 16 x 128x64, 12 x 32x46
   * - Descriptor queue in a register file
     - 6,592
     - 6,165
     - 16 x 128x64, 14 x 32x46

The read ports move the flow-ID multiplexers into the register block, which
registers each read, so the second row is no saving for the chip by itself.
The queue saves 300 um2 of cells for 166 um2 of macros. The largest groups
left are the mappers' prefetched rows (2,048 flops, four ports reading in
every cycle) and the rows in flight in the lanes and the merger (about
2,700). The walker's per-flow message state (about 700 flops) is read twice
a cycle and cleared for a whole port at once, so it stays in flops too. The frame buffer gives each port three fixed slots
of 25 rows (300 rows in two banks of 150), so a port's option change never
moves another port's BFs. A BF starts in either bank, chosen when the BF two
before it starts, so that each row's bank comes up in the mapper's read turn
just before the row is due and two prefetched rows per mapper are enough.

In builds with compression the walker finds the block, the sample position
and the exponent of each compressed container, and the cutter caps a piece so
that it never expands to more than 256 bits. An in-order stage after the
lanes (``hfh_playout_expand``) carries split samples, exponent bytes and the
current exponent from piece to piece, two pieces per cycle, because the
playout's limit is pieces (up to 109 per BF) rather than samples. One
decompressor per lane expands up to 16 samples a cycle into a register, and
the next stage shifts the piece to its place in the BF rows. The extra
register keeps the window shift, the sample fields and the placing shift out
of one cycle.

A BF that starts inside a block takes the exponent that the flow's previous
BF left in a per-flow table (64 x 4 bits). The table stays in flops. Two
containers can end in one cycle, so it needs two write ports and one read
port. A 1R1W register file would need a second copy and a per-flow bit
naming the newer one, and at 64 words two macros cost more than the 256
flops. Without a previous BF, the BF starts at the block's exponent byte and
skips the samples before its own.

Rows read per BF grow with 2M per sample while the block count does not depend
on M, so the playout's worst case is the largest M. A compressed format is
legal only when its data is no longer than the uncompressed data, so the
largest load is w = 17 with M = 16, 0.965 of the uncompressed bytes at N = 8.
The unit tests ``compressed_budget_w17`` (N = 8) and
``compressed_budget_w17_n1`` (N = 1, a valid bit in every BF) run all 64
flows at 96 units at that format and require every BF in time.
``compressed_budget_matched`` runs the same load at w = M = 9, which the
register block now refuses but the playout still handles.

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
the scheduler, which picks it only when no IQ message is due and the line
has room, so control-word traffic fills the line only where IQ leaves room.
The packetizer raises ``pk_sch_room`` while it holds fewer than 32 beats not
yet taken by the MAC. In the default build the beats that the data inside
the compressor can still make (``cp_pk_held_beats``) count against the same
32 beats. The pick goes down the normal message path, and the demapper
fetches its data from the tunnel instead of the pool, so IQ and control-word
messages keep one order and concatenate in one frame.

Control-word messages share frames with IQ messages through the timing of
the pick. The packetizer sets C on a message only when the next descriptor
is already there at the message's header, and an IQ header goes out a few
cycles after its pick. A control-word pick that waits for an idle demapper
(``dm_sch_idle``) always finds the frame closed, so the scheduler also picks
a control-word message while the newest entry of its pick queue is an IQ
pick. The control-word pick then follows that pick by a cycle or two, its
descriptor reaches the packetizer before the IQ message's first data beat,
and the packetizer appends it with C set when the frame has room. With
nothing queued the pick still waits for an idle demapper, and the message
starts a frame of its own on an almost idle line. Either way it adds at most
its own length to the wait of IQ messages that become due after it
(``cw_ul_concat``, ``cw_design_review``).

Staging holds two messages per port (4 x 2 x 64 words of 128 bits,
64 kbit). A message that is still waiting when its port's next quarter
begins is dropped and counted, which is exactly the case the review found
(row 9 of ``design_review.rst``): at 96 units IQ leaves about 39 bytes per
BF, and all subchannels of four option-9 ports need about 64 bytes per BF.

Downlink, the parser forwards control-word messages to the tunnel, which
checks them like IQ messages against its own per-port position and commits
them at the end of a good frame. Each port has one slot per quarter, and a
slot holds the message data as it arrives, beat i of the message in row i
(4 ports x 4 slots x 32 rows of 256 bits, 128 kbit). A quarter's slot is free
again once the quarter has been prepared. A window of one hyperframe accepts
a message from 192 to 256 BFs ahead of its quarter, more than the IQ window
of 150 BFs.

The words of a slot are packed at t bytes in ascending Ns, so the word of
subchannel Ns starts at t times the number of selected subchannels below Ns.
The play side keeps that byte offset for each port (10 bits). It clears the
offset at the quarter's first BF and adds t after every word it reads, so
neither a count of the selection nor a multiply is needed. A word lies in
one row unless it crosses a row end, which only words of 5 and 10 bytes do,
and such a word takes a second read in the next cycle. The row is rotated
by the byte offset and masked to t bytes.

We weighed three ways of meeting the line rate, with the macro areas of the
ASAP7 platform:

.. list-table::
   :header-rows: 1

   * - Store
     - Macros
     - Macro area
     - Rate
   * - one 128-bit word per BF, 4 x 256 words, written one per cycle
     - 16 ``fakeram7_256x32``
     - 5,504 um2
     - one word per cycle, so an option-1 message holds the parser about
       66 cycles for 4 cycles of wire time
   * - the same store behind a buffer of raw beats for four full messages
       (128 x 256 bits)
     - 16 ``fakeram7_256x32`` and one ``fakeram7_256x256``
     - 8,256 um2
     - one beat per cycle into the buffer, but the words still leave it at
       one per cycle, so a run of short-word messages fills it
   * - message rows, 4 x 4 x 32 rows of 256 bits (chosen)
     - 2 ``fakeram7_256x256``
     - 5,504 um2
     - one beat per cycle

The row store costs no more macro area than the word store and places two
macros instead of sixteen. In logic it drops the word assembly of the write
side (a 72-bit carry register and two byte shifters) and adds a rotator of
the 256-bit row, four 10-bit offsets and the second-read state. Synthesized
alone with Yosys (generic synthesis, then abc onto the ASAP7 RVT cells of
the slow corner, which is not the flow of ``make synth``), the downlink
tunnel has 1,178 um2 of standard cells and 910 flops, against 1,346 um2 and
943 flops with the word store.

The tunnel takes one beat per cycle. It takes none in these cycles:

- the cycle in which a message's first beat is offered and the next one,
  while its header is judged (two per message),
- a cycle in which a port begins a BF while a header waits for its
  decision (at most one per BF start),
- each cycle of a word read, because reads go first so that a message
  accepted for the next lap of a slot never overwrites a word still to be
  played (one per tunneled word played, two for a word that crosses a row
  end),
- from the end of a frame until its commits are done (two cycles and one
  per message, longer while a BF start or a ``LOST`` event holds a commit).

Within a frame the tunnel therefore misses at most two cycles per message
and three per BF start of an active port. The unit test ``line_rate`` sends
one frame with a full message (63 words) of each of the four ports, six
times at t = 1 and 16 and three times at t = 5 and 10, and requires that
bound:

.. list-table::
   :header-rows: 1

   * - Words
     - Beats
     - Cycles to take the frame
     - Cycles missed
     - Frame on a 50 Gb/s line
   * - 63 of 1 byte (option 1)
     - 8
     - 17
     - 8
     - 18.2 cycles
   * - 63 of 5 bytes (option 4)
     - 40
     - 49 to 50
     - 8 to 9
     - 72.1 cycles
   * - 63 of 10 bytes (option 6)
     - 80
     - 89 to 92
     - 8 to 11
     - 139.6 cycles
   * - 63 of 16 bytes (Tcw = 128)
     - 128
     - 137 to 142
     - 8 to 13
     - 220.1 cycles

A control-word message thus holds the messages behind it no longer than the
line takes to carry it, at every t, and no MAC backlog builds up behind a
burst of them (``burst_rate`` checks this at Tcw = 128). The header and the
frame end are fixed costs. By count of the states, a frame holding a single
one-beat control-word message keeps the tunnel busy for at least six cycles
after its first beat is offered, more than the 4.5 cycles of a minimum frame
on the line. No test measures that case.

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
   * - Demapper row reads per lane per 8 BFs
     - 512 pieces and about 350 row crossings, 432 reads per lane. With 44
       flows of 260-bit containers, 352 pieces over two rows and 352 over
       one, 528 reads per lane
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

A demapper lane reads one row per cycle, and a piece reads every row it
touches. The cutter gives first place to the other lane after a lone piece and
after the pair that ends each BF of a container over 256 bits. The 256-bit
pieces, which usually touch two rows, therefore alternate between the lanes.
The demapper tests ``budget``, ``budget_mixed``, ``budget_pairs`` and
``budget_pairs_packed`` measure 489, 638, 545 and 545 cycles.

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

The register block keeps the flow configuration in register files wherever a
reader can wait a cycle for it. Only the fields that a unit needs for every
flow in one cycle stay in flops and are broadcast: enable, port and log2 N of
each direction (768 flops) and the downlink ``MAP_BASE`` (704 flops), which
the page buffer looks up up to three times a cycle. Each read port of a file
is its own copy, and every copy takes the same write.

.. list-table:: Register files of the register block
   :header-rows: 1

   * - File
     - Entries x bits
     - Copies (readers)
     - Macros
     - Area (um2)
   * - Uplink formats
     - 64 x 28
     - 3 (scheduler walk and pick, APB and table check)
     - 2 ``fakeregfile_32x46`` each
     - 498
   * - Downlink formats
     - 64 x 61
     - 6 (sweep, flush, parser check and commit, playout, APB and table check)
     - 1 ``fakeregfile_64x64`` each
     - 1,380
   * - Uplink offsets
     - 128 x 13
     - 1 (scheduler at the pick)
     - 1 ``fakeregfile_128x64``
     - 276
   * - Downlink table entries
     - 128 x 19
     - 1 (playout walker)
     - 1 ``fakeregfile_128x64``
     - 276

We costed every file at its macro area before moving it. The downlink
formats alone took 3,904 flops with a 64-way multiplexer per reader, against
1,380 um2 for six macros, and the uplink formats, offsets and table entries
come out the same way. ``MAP_BASE`` is left out of the downlink file because
it must be broadcast anyway, which also lets a copy fit one 64 x 64 macro.
The offsets' mapped bits (128 flops) stay in flops because a new check clears
them all at once.

A read request is answered in the next cycle and the data is valid only in
that cycle. A flow's file entries are written only while its broadcast enable
is clear, and the enable rises at least two cycles after that write, so a
reader that requests a flow while its enable is set always gets the flow's
format. A write that only clears ``ENABLE`` leaves the files alone. The table
check writes only the copy that no port uses, and the readers read the active
or pending copy, so a table read never meets a table write on one entry. Both
rules carry concurrent assertions. APB accesses to the flow registers read the
file through the copy that the table check also uses, with the check first.

Every reader uses the read ports and broadcasts, so the block no longer
drives the full flow arrays. Only the testbenches keep whole formats, in a
package of their own.

We measured the block alone with Yosys (minimal build parameters, the macros
as black boxes, no full flow arrays). The last ``make synth`` of the minimal
build before this change is given for comparison.

.. list-table:: Register block, minimal build
   :header-rows: 1

   * - Run
     - Flops
     - Macros (um2)
   * - ``make synth``, flow configuration in flops
     - 15,262
     - 2,062
   * - Yosys on ``hfh_regs`` alone, flow configuration in register files
     - 6,037
     - 4,487

The standard-cell area of the block alone was not measured, because ABC
failed on the quick Yosys run. The README gives the block's figure from
``make synth`` of the whole design.

The receive parser held 10,364 flops in a Yosys count by module (generic
gates, default build) before its beat queue moved into a register file. The
table gives what holds them, with the widths from the RTL.

.. list-table:: Flops of the receive parser
   :header-rows: 1

   * - Part
     - Before
     - After
   * - Writer in all
     - 3,874
     - 1,823
   * - Writer beat queue, 12 beats of 257 bits
     - 3,084
     - 1,028 (four beats, eight in six ``fakeregfile_32x46``)
   * - Message checks in all
     - 4,213
     - 4,213
   * - Duplicate filter, 2 x 64 entries of valid, flow and slot
     - 1,920
     - 1,920
   * - Checked messages waiting for their valid bit, 8 x 134 bits
     - 1,072
     - 1,072
   * - Input queue and five stages, 131-bit descriptors
     - about 1,200
     - about 1,200
   * - Commit list control, tags, in-flight commits, window runs
     - 954
     - 954
   * - Frame checks, walker and ingress output, beat registers
     - 1,320
     - 1,338 (the walker's end of listed data)

The beat queue is read at its three oldest beats only, so the rest moved into
a register file that is read one beat ahead. The duplicate filter is searched
by every message in one cycle and stays in flops. The queue of checked
messages is written and read once per cycle at most, so it can move into a
register file with a two-entry head (about 800 flops for three
``fakeregfile_32x46``), which is not done yet. The stage and beat registers
are pipeline state. The read ports also remove the 64-way format multiplexers
of the checks and the commit stage, and of the sweep and the flush in the page
buffer. In the same count the parser went from 55,492 to 37,174 cells and the
page buffer from 159,175 to 152,319, with the multiplexers now in the register
block's read ports.

The smaller cuts of this release are in the parser (a 12-beat writer queue
and a one-beat walker, 12,081 to 10,533 flops), the downlink transmit side
(two prefetched rows per mapper, no decompression fields in the minimal
build's playout FIFOs, a two-entry walker queue and no second merger write
register, 8,954 to 6,281 flops), the page buffer and framers (above), and the
register block's event inputs (205 flops).

The registers sit behind a 32-bit APB slave with a 16-bit byte address. Every
register is 32 bits wide and word aligned. Bits not listed read as zero and
ignore writes. The C header ``sw/hfh_regs.h`` carries every address, field
shift and field mask given here.

Access and errors
~~~~~~~~~~~~~~~~~

Every transfer takes at least one wait state. ``hfh_apb_pready`` rises in the
second cycle of the access phase. Reads of a table ``ENTRY`` and of a
counter come from RAMs, so ``hfh_apb_pready`` rises in the third cycle for an
``ENTRY``, a global counter or a control-word counter and in the fourth for a
per-flow counter. An ``ENTRY`` read whose first access cycle meets a read of
the same direction's table check takes one cycle more. A write takes effect at the end of the
first cycle of its access phase. While ``rst_n`` is low ``hfh_apb_pready``
is low.

The port and control-word registers take the port number, and a
``PORT_CTRL`` write its ``OPTION``, from the setup phase. A master must
therefore hold ``apb_hfh_paddr`` and ``apb_hfh_pwdata`` from the setup phase
until ``hfh_apb_pready``, as APB requires, and this includes a transfer whose
access phase waits through a reset.

The flow registers (``UL_FLOW`` to ``DL_SEQ``) are kept in register files, so
every access to them first reads the flow's entry. A read returns
``hfh_apb_pready`` in the third cycle of the access phase. A write is checked
against that entry and the size rule below, takes effect at the end of the
third cycle and returns ``hfh_apb_pready`` in the fourth. The entry is read
in the first cycle in which the same direction's table check does not read a
format and, for the uplink registers, the scheduler does not read one for a
pick. Every cycle that such a read takes delays the access by one cycle.

``hfh_apb_pslverr`` is set with ``hfh_apb_pready`` when a transfer is refused.
A refused write changes nothing, including the other fields of the same
register. A transfer is refused when:

- the address is unmapped or not word aligned (reads return zero),
- a write goes to a read-only register,
- a write is locked (see `Locks`_),
- a written field is outside its legal range (see `Locks`_).

.. list-table:: Access types
   :header-rows: 1

   * - Type
     - Meaning
   * - RO
     - read only, a write is refused
   * - RW
     - read and write
   * - W1C
     - reads the sticky state, writing 1 clears a bit
   * - WO
     - reads as 0, writing 1 starts an action, writing 0 does nothing

Address map
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Base
     - Size
     - Contents
   * - 0x0000
     - 0x24
     - global control, status and interrupts
   * - 0x0100
     - 0x28
     - Ethernet and eCPRI header settings
   * - 0x0200
     - 4 x 0x10
     - CPRI ports, port p at 0x0200 + 0x10·p
   * - 0x0300
     - 4 x 0x10
     - control-word tunnel of port p at 0x0300 + 0x10·p (tunnel builds)
   * - 0x1000
     - 64 x 0x10
     - uplink flows, flow f at 0x1000 + 0x10·f
   * - 0x2000
     - 64 x 0x10
     - downlink flows, flow f at 0x2000 + 0x10·f
   * - 0x4000
     - 2 x 0x400
     - uplink container table, copy c at 0x4000 + 0x400·c
   * - 0x4800
     - 2 x 0x400
     - downlink container table, copy c at 0x4800 + 0x400·c
   * - 0x8000
     - 64 x 0x40
     - per-flow counters, counter n of flow f at 0x8000 + 0x40·f + 4·n
   * - 0x9000
     - 24 x 4
     - global counters, counter n at 0x9000 + 4·n
   * - 0x9080
     - 4 x 0x40
     - control-word counters, counter c of port p at 0x9080 + 0x40·p + 4·c
       (tunnel builds)

Copy 0 is called A and copy 1 is called B. Every address not listed in the
tables below is unmapped, including counter numbers 10 to 15 of a flow,
control-word counter numbers 9 to 15 of a port, and the control-word
registers and counters in a build without ``HFH_CW_TUNNEL``.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 14 12 6 6 10 44

   * - Address
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x0000
     - ``ID``
     - ``MINOR``, ``MAJOR``, ``CODE``
     - 7:0, 15:8, 31:16
     - RO
     - 0x48460100
     - version 1.0 of block 0x4846
   * - 0x0004
     - ``CTRL``
     - ``UL_RESET``
     - 0
     - RW
     - 0
     - uplink reset, kept set until ``STATUS.UL_CLEARED`` reads 1, see the
       reset table of this specification
   * -
     -
     - ``DL_RESET``
     - 1
     - RW
     - 0
     - downlink reset
   * -
     -
     - ``CNT_CLEAR``
     - 4
     - WO
     - 0
     - clear every per-flow and global counter
   * -
     -
     - ``UL_SWITCH``
     - 8
     - WO
     - 0
     - check the inactive uplink table copy and switch to it
   * -
     -
     - ``DL_SWITCH``
     - 9
     - WO
     - 0
     - the same for the downlink table
   * - 0x0008
     - ``STATUS``
     - ``POOL_BUSY``
     - 0
     - RO
     - live
     - the page buffer is building its free list
   * -
     -
     - ``UL_CLEARED``
     - 1
     - RO
     - 0
     - ``UL_RESET`` is set and every message picked before the stop has
       been sent, so uplink state is held clear
   * -
     -
     - ``PORT_RULE``
     - 5:4
     - RO
     - 0
     - result of the last ``PORT_CTRL`` write, see `Locks`_
   * -
     -
     - ``PORT``
     - 9:8
     - RO
     - 0
     - port of that write
   * -
     -
     - ``FLOW_RULE``
     - 13:12
     - RO
     - 0
     - result of the last ``UL_FLOW`` or ``DL_FLOW`` write, see `Locks`_
   * -
     -
     - ``FLOW``
     - 21:16
     - RO
     - 0
     - flow of that write
   * -
     -
     - ``FLOW_DL``
     - 23
     - RO
     - 0
     - that write went to ``DL_FLOW``
   * - 0x000C
     - ``FREE_PAGES``
     - ``COUNT``
     - 10:0
     - RO
     - live
     - free downlink pages
   * - 0x0010
     - ``ERR_STATUS``
     - see `Error status`_
     - 30:0
     - W1C
     - 0
     - sticky event bits
   * - 0x0014
     - ``IRQ_MASK``
     - one bit per ``ERR_STATUS`` bit
     - 30:0
     - RW
     - 0x7FFFFFFF
     - 1 keeps the bit off ``hfh_irq``
   * - 0x0018
     - ``TABLE_STATUS``
     - ``UL_COPY``
     - 0
     - RO
     - 0
     - the copy chosen by the last accepted uplink switch, the other copy is
       the inactive one
   * -
     -
     - ``UL_BUSY``
     - 1
     - RO
     - 0
     - an uplink switch is being checked or waits for ports to flip
   * -
     -
     - ``UL_DONE``
     - 2
     - RO
     - 0
     - the last uplink switch request passed its check and has flipped every
       port
   * -
     -
     - ``UL_REFUSED``
     - 3
     - RO
     - 0
     - the last uplink switch request failed its check
   * -
     -
     - ``UL_PORT_COPY``
     - 7:4
     - RO
     - 0
     - copy in use by each port, bit 4+p for port p
   * -
     -
     - ``UL_PORT_PENDING``
     - 11:8
     - RO
     - 0
     - the port still uses its previous copy for older radio frames
   * -
     -
     - ``DL_COPY``, ``DL_BUSY``, ``DL_DONE``, ``DL_REFUSED``,
       ``DL_PORT_COPY``, ``DL_PORT_PENDING``
     - 16, 17, 18, 19, 23:20, 27:24
     - RO
     - 0
     - the same for the downlink table
   * - 0x001C
     - ``UL_CHECK``
     - ``RULE``
     - 3:0
     - RO
     - 0
     - result of the last uplink check, see `Table check`_
   * -
     -
     - ``INDEX``
     - 13:8
     - RO
     - 0
     - entry or port that failed
   * - 0x0020
     - ``DL_CHECK``
     - ``RULE``, ``INDEX``
     - 3:0, 13:8
     - RO
     - 0
     - the same for the downlink table

Fields marked live follow the page buffer and have no reset value of their
own. ``POOL_BUSY`` is set while the page buffer builds its free list after
reset.

Ethernet registers
~~~~~~~~~~~~~~~~~~

A MAC address is split over two registers. ``_LO`` holds address bits 31:0
and ``_HI`` bits 47:32 in its bits 15:0. Bits 47:40 are the first octet on the
wire.

A new value of ``DEST_MAC``, ``SRC_MAC``, ``VLAN``, ``ETHERTYPE``, ``ECPRI``
or ``MAX_DATA_FIELD`` applies to the uplink headers built after the write
takes effect. Frames already built keep the values they were built with, and
they can leave long after the write while ``tready`` is low. A frame under
construction at the write keeps its Ethernet header, and its later message
headers and the decisions to append more messages to it take the new values.

.. list-table::
   :header-rows: 1
   :widths: 8 16 16 8 6 10 36

   * - Address
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x0100, 0x0104
     - ``DEST_MAC_LO``, ``DEST_MAC_HI``
     - ``DEST_MAC``
     - 31:0, 15:0
     - RW
     - 0
     - destination of uplink frames
   * - 0x0108, 0x010C
     - ``SRC_MAC_LO``, ``SRC_MAC_HI``
     - ``SRC_MAC``
     - 31:0, 15:0
     - RW
     - 0
     - source of uplink frames
   * - 0x0110, 0x0114
     - ``LOCAL_MAC_LO``, ``LOCAL_MAC_HI``
     - ``LOCAL_MAC``
     - 31:0, 15:0
     - RW
     - 0
     - destination accepted on downlink frames
   * - 0x0118
     - ``VLAN``
     - ``VLAN_TCI``
     - 15:0
     - RW
     - 0
     - tag control of uplink frames, VID in bits 11:0
   * -
     -
     - ``VLAN_ENABLE``
     - 16
     - RW
     - 0
     - frames carry a VLAN tag
   * -
     -
     - ``RX_VLAN_CHECK``
     - 17
     - RW
     - 0
     - downlink frames must carry the VID of ``VLAN_TCI``
   * - 0x011C
     - ``ETHERTYPE``
     - ``VALUE``
     - 15:0
     - RW
     - 0xAEFE
     - EtherType of both directions
   * - 0x0120
     - ``ECPRI``
     - ``REVISION``
     - 3:0
     - RW
     - 1
     - eCPRI revision sent and expected
   * -
     -
     - ``IQ_TYPE``
     - 15:8
     - RW
     - 0x80
     - message type of IQ messages
   * -
     -
     - ``CW_TYPE``
     - 23:16
     - RW
     - 0x81
     - message type of control-word messages
   * - 0x0124
     - ``MAX_DATA_FIELD``
     - ``VALUE``
     - 13:0
     - RW
     - 1500
     - largest data field in octets, legal 46 to 9,000

Port registers
~~~~~~~~~~~~~~

Port p uses addresses 0x0200 + 0x10·p to 0x020C + 0x10·p.

.. list-table::
   :header-rows: 1
   :widths: 8 14 14 8 6 8 42

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x0
     - ``PORT_CTRL``
     - ``ENABLE``
     - 0
     - RW
     - 0
     - the port receives and transmits
   * -
     -
     - ``OPTION``
     - 7:4
     - RW
     - 0
     - line-rate option code, 1 to 10, 11 for option 7A, 0 for none
   * - 0x4
     - ``UL_RING``
     - ``UL_RING_BASE``
     - 9:0
     - RW
     - 0
     - first page of the uplink ring, which must end below page 136 (see
       `Locks`_)
   * -
     -
     - ``UL_RING_BFS``
     - 21:16
     - RW
     - 0
     - ring size R in BFs
   * - 0x8
     - ``TX_OFFSET``
     - ``VALUE``
     - 21:0
     - RW
     - 0
     - transmit delay from local time in cycles, legal 0 to 3,340,799,
       see below
   * - 0xC
     - ``SUBCHANNEL2``
     - ``VALUE``
     - 31:0
     - RW
     - 0
     - byte Xs is sent in control word X = 2 + 64·Xs

The port's BF numbering is computed anew after local time locks or
resynchronizes and after a ``TX_OFFSET`` write while locked. The port keeps its
old numbering for 33 cycles after the pulse or the end of the write, then
jumps to the new one. A BF that the new numbering starts within those 33
cycles is not started. The first lock only starts the numbering (see
`Time`_).

Control-word tunnel registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Port p uses addresses 0x0300 + 0x10·p to 0x0308 + 0x10·p in builds with
``HFH_CW_TUNNEL``. The selection is described in `Control-word tunnel`_. The
datapath treats the tunnel of a port as active while the port is enabled with
an ``OPTION`` from 1 to 11 and both ``NS`` and ``XS`` have a bit set. A port
enabled with ``OPTION`` 0 has no active tunnel.

.. list-table::
   :header-rows: 1
   :widths: 8 14 14 8 6 8 42

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x0
     - ``CW_NS_LOW``
     - ``NS``
     - 31:1
     - RW
     - 0
     - subchannels Ns 1 to 31, bit Ns (bit 0 reads zero)
   * - 0x4
     - ``CW_NS_HIGH``
     - ``NS``
     - 31:0
     - RW
     - 0
     - subchannels Ns 32 to 63, bit Ns - 32
   * - 0x8
     - ``CW_CTRL``
     - ``XS``
     - 3:0
     - RW
     - 0
     - indices Xs 0 to 3, bit Xs
   * -
     -
     - ``SEQ_WINDOW``
     - 31:16
     - RW
     - 0
     - downlink sequence window W of the port's control-word flow, 0 turns
       the check off

Flow registers
~~~~~~~~~~~~~~

Uplink flow f uses 0x1000 + 0x10·f to 0x1004 + 0x10·f and downlink flow f
uses 0x2000 + 0x10·f to 0x200C + 0x10·f. ``UL_FLOW`` and ``DL_FLOW`` share
their layout.

.. list-table::
   :header-rows: 1
   :widths: 8 14 14 8 6 8 42

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x0
     - ``UL_FLOW``, ``DL_FLOW``
     - ``ENABLE``
     - 0
     - RW
     - 0
     - the flow is active
   * -
     -
     - ``COMPRESSED``
     - 1
     - RW
     - 0
     - block floating point with ``MANTISSA``-bit mantissas; refused in a
       build without compression
   * -
     -
     - ``PORT``
     - 3:2
     - RW
     - 0
     - CPRI port of the flow
   * -
     -
     - ``WIDTH``
     - 8:4
     - RW
     - 0
     - sample width w, 8 to 20
   * -
     -
     - ``N_LOG2``
     - 11:9
     - RW
     - 0
     - log2 of the BFs per message, 0 to 4
   * -
     -
     - ``SAMPLES``
     - 24:16
     - RW
     - 0
     - samples k per BF
   * -
     -
     - ``MANTISSA``
     - 29:25
     - RW
     - 0
     - mantissa width M, 8 to 16, used when ``COMPRESSED`` is set
   * -
     -
     - ``FLOW_BUSY``
     - 31
     - RO
     - 0
     - ``DL_FLOW`` only, the page buffer is still releasing the flow after a
       disable of the flow, or after a renumbering, disable or enable of its
       port
   * - 0x4
     - ``UL_BUDGET``
     - ``BUDGET``
     - 7:0
     - RW
     - 0
     - uplink deadline budget in BFs
   * - 0x4
     - ``DL_SLOT``
     - ``SLOT_BYTES``
     - 13:0
     - RW
     - 0
     - ring bytes M per message slot
   * - 0x8
     - ``DL_MAP``
     - ``MAP_BASE``
     - 10:0
     - RW
     - 0
     - first page map entry of the ring
   * -
     -
     - ``MAP_SIZE``
     - 26:16
     - RW
     - 0
     - page map entries of the ring
   * - 0xC
     - ``DL_SEQ``
     - ``SEQ_WINDOW``
     - 15:0
     - RW
     - 0
     - sequence window W, 0 turns the check off

Container tables
~~~~~~~~~~~~~~~~

Each direction has two copies of its container table. A copy holds 64 entries
and, per port, a range of entries and the placement mode. Entry i of copy c
is at table base + 0x400·c + 4·i and the range of port p at table base +
0x400·c + 0x100 + 4·p, with table base 0x4000 for the uplink and 0x4800 for
the downlink.

.. list-table::
   :header-rows: 1
   :widths: 10 14 14 8 6 8 40

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 4·i
     - ``ENTRY``
     - ``FLOW``
     - 5:0
     - RW
     - 0
     - flow of the container
   * -
     -
     - ``OFFSET``
     - 28:16
     - RW
     - 0
     - IQ bit offset on a flexible port, ignored on a packed one
   * - 0x100 + 4·p
     - ``RANGE``
     - ``FIRST``
     - 5:0
     - RW
     - 0
     - first entry of the port
   * -
     -
     - ``COUNT``
     - 14:8
     - RW
     - 0
     - number of entries, 0 to 64
   * -
     -
     - ``FLEXIBLE``
     - 16
     - RW
     - 0
     - 1 places containers at their offsets, 0 packs them in entry order

Entries of a port are listed in ascending offset. Entries outside every
port's range are ignored. After reset both copies are empty and copy A is in
use on every port.

Table switch
~~~~~~~~~~~~

We switch a direction's table in these steps:

#. Software writes the inactive copy, which is the copy that
   ``TABLE_STATUS.UL_COPY`` (or ``DL_COPY``) does not name.
#. Software writes 1 to ``CTRL.UL_SWITCH`` (or ``DL_SWITCH``).
   ``UL_BUSY`` rises and the hardware checks the copy.
#. A copy that fails the check is refused. ``UL_BUSY`` falls, ``UL_REFUSED``
   and ``ERR_STATUS.UL_REFUSED`` are set and ``UL_CHECK`` names the first
   failing rule. No port changes copy.
#. A copy that passes becomes ``UL_COPY``. Each port then flips to it at its
   own next radio frame boundary, shown in ``UL_PORT_COPY``.
#. When every port has flipped, ``UL_BUSY`` falls and ``UL_DONE`` and
   ``ERR_STATUS.UL_SWITCHED`` are set.

The check takes at most 4 cycles per entry in the ranges plus 8, so under 270
cycles.

Uplink port p flips at the first received BF start of a radio frame, a BF
start whose Z is lower than that of the BF start before it. The new copy applies to every message whose first BF lies in that radio
frame or later. Downlink port p flips at the start of its transmit BF Z=0,
X=0 and the new copy applies from the following radio frame on, because the
playout prepares BFs ahead of their start. After a flip the port sets its
``PORT_PENDING`` bit, and the previous copy still serves BFs of older radio
frames until the port's next radio frame boundary clears it.

A port flips at once, without a pending copy, when it is disabled, when an
uplink port is out of sync, and when a downlink port has not started a
transmit BF for 174 cycles (local time not locked). A port that falls into
one of these states while its flip or its pending copy waits is handled the
same way at that moment.

Table check
~~~~~~~~~~~

The hardware first checks the four ranges and then walks the entries port by
port, in entry order. The first failure ends the check. Rule 1 is checked on
every port before rule 2, and a lower port number or entry index goes first.
``INDEX`` names the port for rules 1 and 2 and the entry otherwise. Of the
entry rules, the lowest rule number that fails is reported.

.. list-table::
   :header-rows: 1

   * - ``RULE``
     - Name
     - Failure
   * - 0
     - ``NONE``
     - passed, or no check yet
   * - 1
     - ``RANGE``
     - ``FIRST`` + ``COUNT`` is above 64
   * - 2
     - ``RANGE_OVERLAP``
     - the range shares an entry with the range of a lower-numbered port
   * - 3
     - ``FLOW``
     - the entry's flow is disabled, on another port, or has ``WIDTH``
       outside 8 to 20, ``N_LOG2`` above 4 or ``SAMPLES`` of 0
   * - 4
     - ``FLOW_TWICE``
     - the flow already has an entry in this copy
   * - 5
     - ``ODD_OFFSET``
     - flexible port, the offset is odd
   * - 6
     - ``ORDER``
     - flexible port, the offset is below that of the previous entry
   * - 7
     - ``OVERLAP``
     - flexible port, the container starts before the previous one ends
   * - 8
     - ``CAPACITY``
     - the container ends past IQ bit 120m of the port's option (a port
       with option 0 holds nothing)

The flow formats are read during the check, so they must not change until
``UL_BUSY`` falls. The container of a flow is 2wk bits. On a packed port the
check also places container i at the sum of the container sizes of the
entries before it on that port, and the datapath uses those offsets.

Locks
~~~~~

A write is refused when the datapath depends on the register at that moment
or when its value is out of range. The cases are:

.. list-table::
   :header-rows: 1

   * - Register
     - Refused when
   * - ``PORT_CTRL``
     - the port is enabled and the write changes ``OPTION``, or ``OPTION``
       is above 11, or the write sets ``ENABLE`` and the port's uplink ring
       or the total of the enabled ports breaks a port rule (see below)
   * - ``UL_RING``
     - the port is enabled
   * - ``CW_NS_LOW``, ``CW_NS_HIGH``, ``CW_CTRL``
     - the port is enabled
   * - ``TX_OFFSET``
     - the value is above 3,340,799
   * - ``MAX_DATA_FIELD``
     - the value is outside 46 to 9,000
   * - ``UL_FLOW``, ``DL_FLOW``
     - the flow is enabled and the write changes a field other than
       ``ENABLE``, or (downlink) ``FLOW_BUSY`` is set, or the write sets
       ``COMPRESSED`` in a build without compression, or sets ``COMPRESSED``
       with ``MANTISSA`` outside 8 to 16, or sets ``COMPRESSED`` with a format
       whose compressed message would be longer than the uncompressed one
       (see below)
   * - ``UL_BUDGET``, ``DL_SLOT``, ``DL_MAP``, ``DL_SEQ``
     - the flow is enabled, or (downlink) ``FLOW_BUSY`` is set
   * - ``ENTRY``, ``RANGE``
     - the copy is locked
   * - ``CTRL``
     - the write sets ``UL_SWITCH`` while ``UL_BUSY`` or any
       ``UL_PORT_PENDING`` bit is set, or the same for the downlink

A write with ``COMPRESSED`` clear stores any ``MANTISSA`` value, which the
datapath then ignores.

A compressed format must never lengthen a message. With S = k·2^N_LOG2
samples per message, S = 12B + r and r below 12, a ``UL_FLOW`` or
``DL_FLOW`` write that leaves ``COMPRESSED`` set is refused when

  B·(1 + 3M) + (1 + ceil(2rM / 8) if r > 0) > ceil(2wS / 8),

that is, when the compressed message data is longer than the uncompressed
data. Every field of the rule is in the written value, so the outcome does
not depend on what the flow held before. For full blocks the rule allows M
up to w - 1, so a flow with w = 8 is never compressed. A short last block
can refuse M = w - 1 as well (w = 10, k = 2, N = 1 and M = 9 give 6 bytes
against 5).

Every ``UL_FLOW`` and ``DL_FLOW`` write, accepted or not, loads
``STATUS.FLOW_RULE``, ``STATUS.FLOW`` and ``STATUS.FLOW_DL``. When several
rules fail, the lowest number is reported.

.. list-table::
   :header-rows: 1

   * - ``FLOW_RULE``
     - Meaning
   * - 0
     - the write was accepted
   * - 1
     - refused because the flow is enabled or (downlink) ``FLOW_BUSY`` is
       set
   * - 2
     - refused for ``COMPRESSED`` in a build without compression or for
       ``MANTISSA`` outside 8 to 16
   * - 3
     - refused because the compressed message would be longer than the
       uncompressed one

Two port rules protect the page buffer and the line budget. With m the
multiplier of the option that the write sets, R the port's ``UL_RING_BFS``
and B its ``UL_RING_BASE``, a ``PORT_CTRL`` write that sets ``ENABLE`` is
refused when:

- the ring ends in the downlink pool, that is B + ceil(15·m·R / 256) is
  above 136,
- the multipliers of the enabled ports, this one included, add up to more
  than 96 units.

Every ``PORT_CTRL`` write, accepted or not, loads ``STATUS.PORT_RULE`` and
``STATUS.PORT``:

.. list-table::
   :header-rows: 1

   * - ``PORT_RULE``
     - Meaning
   * - 0
     - the write was accepted
   * - 1
     - refused for ``OPTION``
   * - 2
     - refused because the ring reaches the downlink pool
   * - 3
     - refused because the enabled ports would exceed 96 units

The rules are checked only when a port is enabled. ``OPTION`` and
``UL_RING`` are locked while the port is enabled and a disable that keeps
``OPTION`` is never refused, so every enabled port obeys both rules at all
times. Software may
write a disabled port's option and ring in either order, and may pass
through settings that break a rule on the way. Any legal set of ports is
reached by disabling the ports that change, writing them, and enabling them
one at a time, because no partial set carries more units than the final
one. Note that the rings of the enabled ports must also not overlap and R
must be at least 20 with R·m a multiple of 32. The hardware does not check
these.

A table copy is locked when it is the direction's ``UL_COPY`` (or
``DL_COPY``). Both copies of a direction are locked while its ``BUSY`` bit or
any of its ``PORT_PENDING`` bits is set. A port or flow is therefore
disabled by writing its register with ``ENABLE`` cleared and every other
field unchanged.

Counters
~~~~~~~~

Every counter is 32 bits, read only, and wraps. Counter n of flow f is at
0x8000 + 0x40·f + 4·n and global counter n at 0x9000 + 4·n.

.. list-table:: Per-flow counters
   :header-rows: 1

   * - n
     - Name
     - Counts
   * - 0
     - ``SENT``
     - uplink messages sent
   * - 1
     - ``DROPPED``
     - uplink messages dropped
   * - 2
     - ``DEADLINE``
     - uplink messages sent after their deadline
   * - 3
     - ``ACCEPTED``
     - downlink messages committed
   * - 4
     - ``LATE``
     - downlink messages late
   * - 5
     - ``EARLY``
     - downlink messages early
   * - 6
     - ``DUPLICATE``
     - downlink duplicates
   * - 7
     - ``SEQUENCE``
     - downlink messages outside the sequence window
   * - 8
     - ``FORMAT``
     - downlink messages with a format error
   * - 9
     - ``LOST``
     - downlink messages missing when played

.. list-table:: Global counters
   :header-rows: 1

   * - n
     - Name
     - Counts
   * - 0
     - ``RX_BAD_FRAME``
     - received frames with ``tuser`` set
   * - 1
     - ``RX_FILTERED``
     - received frames with a wrong destination, VLAN or EtherType
   * - 2
     - ``RX_OVERSIZE``
     - received data fields over ``MAX_DATA_FIELD``
   * - 3
     - ``RX_RUNT``
     - received frames shorter than their headers and one message
   * - 4
     - ``RX_CHAIN_OVERRUN``
     - frames whose chain ran past the frame end
   * - 5
     - ``RX_EXCESS_MSG``
     - frames with more than 64 messages
   * - 6
     - ``RX_UNKNOWN``
     - messages of an unknown type or a disabled flow
   * - 7
     - ``RX_REVISION``
     - messages with a wrong revision
   * - 8
     - ``POOL_EXHAUSTED``
     - messages dropped for lack of a free page
   * - 9
     - ``CW_DROPPED``
     - control-word messages dropped
   * - 10
     - ``TIMING_RESYNC``
     - resynchronizations of local time
   * - 11
     - ``RX_FIFO_OVERFLOW``
     - frames lost at the receive FIFO
   * - 12 to 15
     - ``PORTn_SYNC_LOSS``
     - falls of receive sync on port n
   * - 16 to 19
     - ``PORTn_SEQUENCE``
     - Z or X discontinuities on port n
   * - 20 to 23
     - ``PORTn_UL_OVERRUN``
     - received BFs discarded because their ring slot was protected

In builds with the tunnel, each port n has its control-word counters at
0x9080 + 0x40·n + 4·c. They are kept, read and cleared like the global
counters.

.. list-table:: Control-word counters
   :header-rows: 1

   * - c
     - Name
     - Counts
   * - 0
     - ``CWn_SENT``
     - uplink control-word messages sent
   * - 1
     - ``CWn_DROPPED``
     - uplink control-word messages dropped
   * - 2
     - ``CWn_ACCEPTED``
     - downlink control-word messages committed
   * - 3
     - ``CWn_LATE``
     - downlink control-word messages late
   * - 4
     - ``CWn_EARLY``
     - downlink control-word messages early
   * - 5
     - ``CWn_DUPLICATE``
     - downlink control-word duplicates
   * - 6
     - ``CWn_SEQUENCE``
     - downlink control-word messages outside the sequence window
   * - 7
     - ``CWn_FORMAT``
     - downlink control-word messages with a format error
   * - 8
     - ``CWn_LOST``
     - quarters sent without a committed control-word message

Events reach the per-flow counters through a queue per source, 16 events
deep for the playout, 4 for the packetizer, 2 for the page buffer and 8 for
the other sources. The per-flow counters sit in four RAMs: ``SENT`` with
``DEADLINE``, ``DROPPED``, ``ACCEPTED`` to ``FORMAT``, and ``LOST``. The
packetizer raises one event for each IQ message as it judges the message's
deadline, and that event counts ``SENT`` and, for a late message,
``DEADLINE`` in one access. Each RAM takes one
event per cycle and gives up that cycle to a read of one of its counters.
The ``SENT`` and ``LOST`` RAMs serve the packetizer and the playout ahead of
any other queue. The global counters, and the control-word counters in builds
with the tunnel, sit in a fifth RAM. Global events come on 12 channels
without a ready, each driven from a flop of its source, and every channel can
raise an event for any counter in every cycle. Each global event adds to a
pending count of its counter, and a sweep adds one pending count to the RAM
in every cycle that no global or control-word counter read takes.

A counter can therefore lag its event. A read includes every event presented
to the register block at least 100 cycles before the first cycle of its
access phase and no event presented in that cycle or later.

The packetizer presents the event of an IQ message 2 to 162 cycles after the
MAC takes the beat that carries the message's first byte. ``SENT`` and
``DEADLINE`` therefore include a message in every read whose access phase
begins 262 cycles or more after that beat, and in no read whose access phase
begins within 2 cycles of it.

No event is lost. The scheduler and the parser hold back their next event
while their queue has fewer than 5 free entries, and the parser then slows
the receive stream through ``hfh_mac_rx_tready``. The page buffer holds back
while both entries of its queue are taken. The playout cannot wait, but it
raises at most 64 events in any 87 cycles and is served first, so its queue
never fills. The packetizer is served first and judges a message only while its
queue holds two events or fewer, so its queue never fills either. Its
messages wait for their judgement only in the cycles that reads of the
``SENT`` RAM take, at most one in five. An event that still finds its queue full is dropped,
and the checker reports it.

The bound holds at the worst load, with every source at its own limit and
back-to-back counter reads:

- The ``DROPPED`` RAM serves only the scheduler's queue of 8 events and the
  ``ACCEPTED`` RAM only the two parser queues of 16 events between them.
  These drain within 21 cycles even when every fifth cycle goes to a read.
- The ``SENT`` RAM serves only the packetizer, whose queue holds at most
  three events, so they are counted within 5 cycles even when every fifth
  cycle goes to a read.
- In the ``LOST`` RAM, the playout's events and reads can take every cycle
  for at most 81 cycles in a row (64 events and 17 reads). Any 83 cycles
  after the playout's queue was empty leave at least two cycles free, so
  both of the page buffer's queued events are counted within 83 cycles.
- Global and control-word counter reads take at most one cycle in four, so
  the sweep reaches each of its 24 counters within 32 cycles, or each of its
  60 counters within 80 cycles in a build with the tunnel. An event is in the
  pending count in the cycle after it is presented, and a sweep step is seen
  by a read whose first access cycle comes one cycle later, so such a read
  includes every event presented 81 cycles before it or earlier.

Writing ``CTRL.CNT_CLEAR`` clears every counter in the cycle the write takes
effect, so there is no clear in progress and a read that follows returns
zero plus the events counted since. An event presented in the first access
cycle of the clearing write or earlier is discarded, even if it was still
queued. An event presented in any later cycle is counted. After reset every
counter reads zero in the same way.

We keep a cleared flag per counter next to the counter RAMs instead of
walking them, so events never wait for a clear and the RAMs need no
initialization after reset.

Error status
~~~~~~~~~~~~

A bit of ``ERR_STATUS`` is set by its event and stays set until software
writes 1 to it. An event in the same cycle as the clearing write keeps the
bit set. ``hfh_irq`` is high while any bit is set whose ``IRQ_MASK`` bit is
0. ``CTRL.CNT_CLEAR`` does not touch ``ERR_STATUS``.

.. list-table::
   :header-rows: 1

   * - Bits
     - Name
     - Set by
   * - 23:0
     - global counter names
     - bit n by every event of global counter n
   * - 24
     - ``UL_FLOW``
     - ``DROPPED`` or ``DEADLINE`` on any flow
   * - 25
     - ``DL_FLOW``
     - ``LATE``, ``EARLY``, ``DUPLICATE``, ``SEQUENCE``, ``FORMAT`` or
       ``LOST`` on any flow
   * - 26
     - ``UL_REFUSED``
     - an uplink table copy failing its check
   * - 27
     - ``DL_REFUSED``
     - a downlink table copy failing its check
   * - 28
     - ``UL_SWITCHED``
     - an uplink switch completing on every port
   * - 29
     - ``DL_SWITCHED``
     - a downlink switch completing on every port
   * - 30
     - ``CW_DL``
     - ``CWn_LATE``, ``CWn_EARLY``, ``CWn_DUPLICATE``, ``CWn_SEQUENCE``,
       ``CWn_FORMAT`` or ``CWn_LOST`` on any port, never set in a build
       without the tunnel

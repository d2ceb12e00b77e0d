==================================
Jember-DPI interface specification
==================================

1 Design
========

Jember-DPI is a stateful inspection and selective-capture block with four
100GbE ingress ports. It runs on one clock (``clk``, 480 MHz) with one
active-low asynchronous reset (``rst_n``). Frames are stored whole in a 2 MiB
packet buffer of 8,192 cells of 256 bytes. Each accepted frame is parsed and
looked up in a flow table of 64K to 4M records. The table is held in external
memory behind a 4,096-entry cache. A packet is then inspected by one of 64
threads, which runs the flow's state machine by searching a 512-entry ternary
program store and applying the action of each matching entry. The program
store holds two banks, so that a whole new program can be loaded under
traffic and made active by one command. Every accepted
packet ends with exactly one verdict. Kept packets are written with a 32-byte
trailer into one of 16 host capture rings, which also carry event records and
flow-end records.

The execution model follows *The Design of an Associative Processing System
for Network Monitoring* (sections 5.1 and 5.2). The flow context takes the
place of the paper's dynamic channel.

This document states what is seen at the ports and registers. A reference
model written from it predicts every verdict, record, descriptor and counter.
Where two events can meet on one address or resource, the outcome is given,
or the order is stated to be free (section 10).

1.1 Conventions
---------------

Bits are numbered ``[msb:lsb]``. A structure given as a field table is packed
with its first field at the most significant end. When a structure is stored
in memory, byte *k* of the memory image holds bits ``[8k+7:8k]`` of the
structure, so multi-byte fields that are byte-aligned read as little-endian
integers. Times are in nanoseconds unless given in cycles of ``clk``.
Lengths and offsets are in bytes.

1.2 Configurations
------------------

The top level ``jm_top`` takes one configuration parameter ``CFG``. The table
below gives the two configurations built. Register addresses and record
formats are the same in both. Registers and counters of ports, engines,
slices and rings that a configuration does not have are not defined
(section 9.1).

.. list-table::
   :header-rows: 1
   :widths: 40 15 15

   * - Parameter
     - Full
     - Proof
   * - Ingress ports
     - 4
     - 2
   * - Packet buffer cells (256 bytes)
     - 8,192
     - 16
   * - Packet IDs per port
     - 512
     - 8
   * - Engines x threads per engine
     - 4 x 16
     - 1 x 4
   * - Program store entries
     - 512
     - 8
   * - Cache slices x sets per slice x lines per set
     - 4 x 256 x 4
     - 1 x 2 x 4
   * - Outstanding fills
     - 256
     - 4
   * - Capture rings
     - 16
     - 2
   * - Call stack depth
     - 4
     - 4

2 Ports
=======

2.1 Clock and reset
-------------------

The block has one clock domain. The table below lists the clock, reset and
interrupt pins.

.. list-table::
   :header-rows: 1
   :widths: 20 8 10 62

   * - Signal
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 480 MHz. Every port is synchronous to its rising edge.
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low. Assertion takes effect at once.
       Deassertion is synchronized inside the block and reaches the logic
       two clock edges after the pin rises (section 11).
   * - ``irq_ring``
     - out
     - rings
     - Bit *r* is the descriptor interrupt of ring *r* (section 8.7). Level.
   * - ``irq_block``
     - out
     - 1
     - Block interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``. Level.

2.2 Ingress ports
-----------------

Each ingress port is an AXI4-Stream slave with a 256-bit data path. The
signals are packed arrays indexed by port number *p*. The table below lists
them.

.. list-table::
   :header-rows: 1
   :widths: 20 8 10 62

   * - Signal
     - Dir
     - Width
     - Description
   * - ``s_axis_tvalid[p]``
     - in
     - 1
     - Beat valid.
   * - ``s_axis_tready[p]``
     - out
     - 1
     - 0 during reset, 1 in every other cycle. A port never applies
       back-pressure.
   * - ``s_axis_tdata[p]``
     - in
     - 256
     - Frame bytes. Byte *i* of the beat is ``tdata[8i+7:8i]``. Byte 0 of the
       first beat is the first byte of the destination MAC address.
   * - ``s_axis_tkeep[p]``
     - in
     - 32
     - Valid bytes of the last beat, contiguous from bit 0. Ignored on other
       beats, which carry 32 bytes each.
   * - ``s_axis_tlast[p]``
     - in
     - 1
     - Last beat of a frame.
   * - ``s_axis_tuser[p]``
     - in
     - 65
     - Sideband, laid out in the table below.

The ``tuser`` fields are taken from different beats, as the table below shows.

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - Bits
     - Taken from
     - Meaning
   * - ``[63:0]``
     - first beat
     - MAC timestamp in ns (``mac_time``), copied to the trailer
   * - ``[64]``
     - last beat
     - FCS error. A frame with this bit set is dropped.

The frame length counts the bytes as the MAC delivers them, FCS included. It
is 32 times the number of beats before the last, plus the number of ones in
the last beat's ``tkeep``. Frame acceptance is specified in section 3.

2.3 Flow memory master
----------------------

The flow memory port is an AXI4 master with 64-bit addresses, 512-bit data
and 8-bit IDs. It reads and writes the flow table only (section 7). The table
below lists its signals. AXI4 signals not listed are not present, and the
slave should take their default values.

.. list-table::
   :header-rows: 1
   :widths: 30 8 10 52

   * - Signal
     - Dir
     - Width
     - Description
   * - ``m_mem_awid``, ``m_mem_arid``
     - out
     - 8
     - Transaction ID. Reads outstanding at the same time have distinct IDs.
       Write IDs are not specified.
   * - ``m_mem_awaddr``, ``m_mem_araddr``
     - out
     - 64
     - Byte address, 64-byte aligned.
   * - ``m_mem_awlen``, ``m_mem_arlen``
     - out
     - 8
     - Beats minus one (1 or 3, see below).
   * - ``m_mem_awsize``, ``m_mem_arsize``
     - out
     - 3
     - Always 6 (64 bytes per beat).
   * - ``m_mem_awburst``, ``m_mem_arburst``
     - out
     - 2
     - Always 1 (INCR).
   * - ``m_mem_awvalid``, ``m_mem_awready``
     - out, in
     - 1
     - Write address handshake.
   * - ``m_mem_wdata``
     - out
     - 512
     - Write data. Byte lane *i* is ``wdata[8i+7:8i]`` at address + *i*.
   * - ``m_mem_wstrb``
     - out
     - 64
     - Always all ones.
   * - ``m_mem_wlast``, ``m_mem_wvalid``, ``m_mem_wready``
     - out, out, in
     - 1
     - Write data handshake. Data beats follow the order of the write
       addresses.
   * - ``m_mem_bid``, ``m_mem_bresp``, ``m_mem_bvalid``, ``m_mem_bready``
     - in, in, in, out
     - 8, 2, 1, 1
     - Write response.
   * - ``m_mem_arvalid``, ``m_mem_arready``
     - out, in
     - 1
     - Read address handshake.
   * - ``m_mem_rid``, ``m_mem_rdata``, ``m_mem_rresp``, ``m_mem_rlast``,
       ``m_mem_rvalid``, ``m_mem_rready``
     - in (``rready`` out)
     - 8, 512, 2, 1, 1, 1
     - Read data. Responses to different IDs may return in any order, and
       the beats of reads with different IDs may be interleaved. Each beat
       must carry the ID of an outstanding read, and ``rlast`` must be set
       on the last beat of each read.

The block issues the four kinds of transaction in the table below. Addresses
are given in section 7.1.

.. list-table::
   :header-rows: 1
   :widths: 22 12 16 50

   * - Transaction
     - Channel
     - Length
     - Address and data
   * - Fill, scanner read
     - read
     - 4 beats
     - One bucket, 256 bytes at its bucket address
   * - Write-back
     - write
     - 2 beats
     - One record, 128 bytes at its record address
   * - Scanner delete
     - write
     - 2 beats
     - One record of zeros at its record address
   * - Table clear
     - write
     - 4 beats
     - One bucket of zeros at its bucket address

A response of SLVERR or DECERR is an error. A read is in error when any of
its beats is. OKAY and EXOKAY are success. The block may hold ``rready`` and
``bready`` low. The handling of errors is given in section 7.4.

2.4 Host master
---------------

The host port is an AXI4 master with 64-bit addresses, 512-bit data and 6-bit
IDs. It writes the capture rings and never reads, so it has no read channels.
The table below lists its signals.

.. list-table::
   :header-rows: 1
   :widths: 30 8 10 52

   * - Signal
     - Dir
     - Width
     - Description
   * - ``m_host_awid``
     - out
     - 6
     - Write ID. Values are not specified.
   * - ``m_host_awaddr``
     - out
     - 64
     - Byte address, 64-byte aligned.
   * - ``m_host_awlen``
     - out
     - 8
     - Beats minus one, 0 to 63.
   * - ``m_host_awsize``, ``m_host_awburst``
     - out
     - 3, 2
     - Always 6 and 1 (INCR).
   * - ``m_host_awvalid``, ``m_host_awready``
     - out, in
     - 1
     - Write address handshake.
   * - ``m_host_wdata``, ``m_host_wstrb``
     - out
     - 512, 64
     - Write data and byte strobes (sections 8.5 and 8.6).
   * - ``m_host_wlast``, ``m_host_wvalid``, ``m_host_wready``
     - out, out, in
     - 1
     - Write data handshake. Data beats follow the order of the write
       addresses.
   * - ``m_host_bid``, ``m_host_bresp``, ``m_host_bvalid``, ``m_host_bready``
     - in, in, in, out
     - 6, 2, 1, 1
     - Write response. Responses may return in any order across IDs.

No burst crosses a 4 KB boundary, and every byte written lies inside the data
area or the descriptor area of a ring that is enabled or still draining
(section 8.8). An error response (SLVERR or DECERR) is counted in
``host_bus_error`` and sets ``IRQ_STATUS.HOST_BUS_ERROR``. The write still
counts as complete for descriptor ordering, so the ring carries on.

2.5 Register slave
------------------

The register port is an AXI4-Lite slave with 16-bit byte addresses and 32-bit
data. The table below lists its signals. The register map is in section 9.

.. list-table::
   :header-rows: 1
   :widths: 30 8 10 52

   * - Signal
     - Dir
     - Width
     - Description
   * - ``s_csr_awaddr``, ``s_csr_awvalid``, ``s_csr_awready``
     - in, in, out
     - 16, 1, 1
     - Write address.
   * - ``s_csr_wdata``, ``s_csr_wstrb``, ``s_csr_wvalid``, ``s_csr_wready``
     - in, in, in, out
     - 32, 4, 1, 1
     - Write data.
   * - ``s_csr_bresp``, ``s_csr_bvalid``, ``s_csr_bready``
     - out, out, in
     - 2, 1, 1
     - Write response, OKAY (0) or SLVERR (2).
   * - ``s_csr_araddr``, ``s_csr_arvalid``, ``s_csr_arready``
     - in, in, out
     - 16, 1, 1
     - Read address.
   * - ``s_csr_rdata``, ``s_csr_rresp``, ``s_csr_rvalid``, ``s_csr_rready``
     - out, out, out, in
     - 32, 2, 1, 1
     - Read data and response, OKAY (0) or SLVERR (2).

The write address and write data may arrive in either order or in the same
cycle. The slave holds one write and one read at a time, and the two proceed
independently. Apart from the first cycle after reset (section 11.1), the
slave may hold ``awready``, ``wready`` and ``arready`` low for any number of
cycles.

2.6 Interrupts
--------------

Both interrupt outputs follow their sources within two cycles.
``irq_ring[r]`` is high while ``RING_IRQ[r]`` bit 0 is set.

3 Frame acceptance
==================

3.1 Port states
---------------

Each port decides at a frame's first beat whether the frame is received or
dropped, and it counts the frame at its last beat. The port is in one of
the states in the table below.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - State
     - Behaviour
   * - RESYNC
     - Every beat is discarded. The beat with ``tlast`` increments the
       ``resync`` counter and moves the port to its frame boundary. The port
       enters RESYNC when it leaves reset and whenever ``CTRL.ENABLE`` goes
       from 0 to 1, whatever it was doing.
   * - Boundary
     - The next beat starts a frame. If ``CTRL.ENABLE`` is 0 the whole frame
       is discarded and counted in ``disabled``. Otherwise it is received.
   * - Receiving
     - Beats are written into cells until ``tlast``. Clearing
       ``CTRL.ENABLE`` does not stop a frame already started.

A change of ``CTRL.ENABLE`` applies to every frame whose first beat is taken
after the cycle in which the write's response is presented. A frame whose
first beat comes earlier may see either value.

3.2 Drop classes
----------------

Every beat with ``tlast`` increments exactly one of the eight per-port
counters ``accepted``, ``runt``, ``giant``, ``bad_fcs``, ``no_cell``,
``no_id``, ``disabled`` and ``resync``. A received frame that fails several
checks is counted in the first class that applies, in the order of the
table below.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Class
     - Condition
   * - ``giant``
     - Length above 9,600 bytes. The frame is discarded from the beat that
       passes 9,600 bytes to its last beat.
   * - ``runt``
     - Length below 60 bytes.
   * - ``bad_fcs``
     - ``tuser[64]`` set on the last beat.
   * - ``no_cell``
     - No free cell when a beat needed one. The frame is discarded to its last
       beat and every cell it took is returned.
   * - ``no_id``
     - No free packet ID in the port's pool at the first beat.

A dropped frame gets no sequence number, no verdict and no record. Whether a
frame meets ``no_cell`` or ``no_id`` depends on the occupancy of the block,
so a model must accept either for a frame that arrives while the buffer or
the port's ID pool is nearly exhausted.

The free list is split into 16 classes by the start bank of a cell, which is
the low four bits of its number (section 12.7). In every cycle each port is
offered the head of one class, and a port that starts a cell takes the offered
cell. Each port also holds up to two free cells in a stash, which it takes
from when its offered class is empty.

The stashes are refilled through four refill slots, one for each row of four
classes (classes 4\ *r* to 4\ *r* + 3). In every cycle a slot takes the
first non-empty class of its row at or after a pointer of its own, which then
moves past that class. The ports with room in their stash and the slots that
found a cell are each taken round robin and matched in turn, one cell a port.
A refill never takes from a class whose head is offered in that cycle, nor
from a class that is offered in the next cycle. Every class is therefore open
to refills in at least two consecutive cycles of any four, and a stash with
room is refilled within three cycles while no other stash has room and a free
cell lies outside the stashes. The cells in the stashes of the other ports are
out of a port's reach, so up to two free cells for each other port, six at
full size, cannot be taken by a given frame. A cell is free once no packet and
no frame holds it. A dropped frame holds its cells until its last beat has
arrived and every beat it stored has been written, and a released packet
holds them until its release lane has returned them.

A refill is made in every cycle in which a stash has room and a slot has
found a cell, and each stash takes at most two. While free cells lie outside
the stashes, every stash is therefore full at most 17 cycles after any port
last took a cell. The cells of one frame are taken at least eight cycles
apart, so a port that is the only one with room refills its stash between
two takes of a frame. A frame of *n* cells that starts at least 17 cycles
after any port last took a cell, and while no other frame is open until its
last beat, is therefore accepted if at least *n* + 6 cells are free and it
passes the other checks, whatever the start banks of the free cells. It is
dropped as ``no_cell`` if fewer than *n* cells are free, and either may occur
between these figures. These figures are of the full configuration. The proof
configuration has none, and there a frame of *n* cells is dropped as
``no_cell`` if fewer than *n* cells are free and may be accepted or dropped
otherwise.

The figure covers a frame received alone. A class gives at most three cells in
any four cycles at full size, because it is never taken in the cycle before it
is offered. Two-beat frames back to back on all four ports take two cells a
cycle, so they are dropped as ``no_cell`` while the free cells lie in two
classes or fewer, however many cells are free.

3.3 Accepted packets
--------------------

A frame that passes every check is accepted at the cycle its last beat is
taken, and becomes a packet. It receives the attributes in the table below.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Attribute
     - Value
   * - Packet ID
     - 11 bits. Bits ``[10:9]`` hold the port. The local ID in bits
       ``[8:0]`` is not specified.
   * - Sequence number
     - 16 bits per port. The first packet accepted after reset gets 0, and
       each accepted packet gets the previous value plus one, modulo 2^16.
   * - ``arrival_time``
     - The block time (``TIME_LO``, ``TIME_HI``) in the cycle the last beat
       is taken. It is the only time used for flow aging.
   * - ``mac_time``
     - ``tuser[63:0]`` of the first beat. It goes to the trailer only.
   * - ``length``
     - The frame length, 60 to 9,600.

Arrival order is the order in which last beats are taken. Packets whose last
beats are taken in the same cycle are ordered by port number, lower first.

4 Parsing
=========

4.1 Headers
-----------

The parser reads the Ethernet header, up to two VLAN tags, an IPv4 header
with options or the IPv6 base header, and the first bytes of a TCP or UDP
header. It treats the frame as ``length`` bytes, FCS included. Every byte it
reads lies in the first 96 bytes of the frame.

A tag is an EtherType of 0x8100 or 0x88A8 at offset 12 or 16, followed by
two bytes of tag control. The EtherType after the tags selects the network
layer. The value 0x0800 is IPv4 and 0x86DD is IPv6. Any other value, including
a third tag, makes the frame non-IP.

The network layer and transport layer are classified as follows:

* IPv4 requires version 4 and IHL of 5 or more. The protocol field gives the
  transport layer. The packet is a fragment when MF is set or the fragment
  offset is nonzero, and a later fragment when the offset is nonzero.
* IPv6 requires version 6. The next header field of the base header is taken
  as the protocol. Extension headers are left to programs.
* Protocol 6 is TCP and 17 is UDP, except in a later fragment. The ports are
  the first four bytes of the transport header, source port first.
* A frame is malformed when the version is wrong, the IHL is below 5, or a
  byte the parser must read lies at or past ``length``. The bytes it must read
  are the IPv4 header (IHL x 4 bytes) or the 40-byte IPv6 header, and then,
  except in a later fragment, 13 bytes of a TCP header or 4 bytes of a UDP
  header.

4.2 Flow class
--------------

The 12-bit flow class is laid out as in the table below.

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

   * - Bits
     - Field
     - Values
   * - ``[11:10]``
     - ``l2``
     - 0 no tag, 1 one tag, 2 two tags. Value 3 is not produced.
   * - ``[9:8]``
     - ``l3``
     - 0 non-IP, 1 IPv4, 2 IPv6, 3 malformed
   * - ``[7:6]``
     - ``l4``
     - 0 none, 1 TCP, 2 UDP, 3 other protocol
   * - ``[5]``
     - ``fragment``
     - IPv4 fragment
   * - ``[4]``
     - ``later_fragment``
     - IPv4 fragment with nonzero offset
   * - ``[3]``
     - ``ip_options``
     - IPv4 with IHL above 5
   * - ``[2]``
     - ``truncated``
     - Set for every malformed frame
   * - ``[1:0]``
     - reserved
     - 0

The table below gives the parse results of each kind of frame. A frame that
is not valid for a flow (``flow_valid`` = 0) bypasses the flow table and
runs with a null context (section 6.4).

.. list-table::
   :header-rows: 1
   :widths: 24 10 10 12 44

   * - Frame
     - ``l3``
     - ``l4``
     - ``flow_valid``
     - Ports and flags
   * - Non-IP
     - 0
     - 0
     - 0
     - Key all zero
   * - Malformed
     - 3
     - 0
     - 0
     - Key all zero, ``truncated`` = 1, every other flag 0
   * - IPv4 or IPv6, TCP or UDP
     - 1 or 2
     - 1 or 2
     - 1
     - Ports from the header
   * - IPv4 later fragment
     - 1
     - 0
     - 1
     - Ports zero, protocol kept, ``fragment`` = ``later_fragment`` = 1
   * - IPv4 or IPv6, other protocol
     - 1 or 2
     - 3
     - 1
     - Ports zero

The flow class index used for the class registers is ``{l3, l4}``, flow class
bits ``[9:6]``.

4.3 Offsets
-----------

The parser gives three offsets of 8 bits each, as the table below shows. Here
*t* is the number of tags. For non-IP and malformed frames all three are
``14 + 4t``.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Offset
     - Value
   * - ``l3_offset``
     - ``14 + 4t``
   * - ``l4_offset``
     - ``l3_offset + 4 x IHL`` for IPv4, ``l3_offset + 40`` for IPv6
   * - ``payload_offset``
     - ``l4_offset`` plus 4 x the TCP data offset field (used as found) for
       TCP and 8 for UDP. Other protocols and later fragments get
       ``l4_offset``.

4.4 Flow key and hashes
-----------------------

The flow key is 297 bits, laid out as in the table below. IPv4 addresses sit
in the low 32 bits of the address fields with the upper bits zero. The key of
a frame with ``flow_valid`` = 0 is all zero.

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Content
   * - ``[296:169]``
     - ``src_addr``
     - Source address
   * - ``[168:41]``
     - ``dst_addr``
     - Destination address
   * - ``[40:25]``
     - ``src_port``
     - Source port
   * - ``[24:9]``
     - ``dst_port``
     - Destination port
   * - ``[8:1]``
     - ``protocol``
     - IPv4 protocol or IPv6 next header
   * - ``[0]``
     - ``ipv6``
     - 1 for IPv6

Two 32-bit hashes are computed with CRC-32C (Castagnoli polynomial, reflected
input and output, initial value 0xFFFFFFFF, final XOR 0xFFFFFFFF, check value
0xE3069283 over the ASCII string ``123456789``). The hashed message is 38
bytes: ``src_addr`` (16 bytes, most significant first), ``dst_addr`` (16),
``src_port`` (2, most significant first), ``dst_port`` (2), ``protocol`` (1)
and ``ipv6`` (1 byte, 0 or 1).

* The table hash is the CRC of the key as it is. It selects the bucket.
* The symmetric hash is the CRC of the key with the source and destination
  swapped when needed, so that the pair (address, port) that is smaller as an
  unsigned number (address compared first) comes first. Both directions of a
  conversation get the same value. It can select the capture ring.

For example, TCP from 10.0.0.1 port 1234 to 10.0.0.2 port 80 has table hash
0x62AD1EB5 and symmetric hash 0x62AD1EB5. The reverse direction has table
hash 0x57C3526B and the same symmetric hash.

5 Program store
===============

5.1 Search key
--------------

A search key is 112 bits, laid out as in the table below.

.. list-table::
   :header-rows: 1
   :widths: 14 20 66

   * - Bits
     - Field
     - Source
   * - ``[111:48]``
     - ``data``
     - Eight frame bytes at the current offset *o*. Byte *o* + *i* is in
       bits ``[111-8i:104-8i]``, so bit 111 is bit 7 of byte *o*. Bytes at or
       past ``length`` read as zero.
   * - ``[47:36]``
     - ``state``
     - Current state
   * - ``[35:24]``
     - ``channel``
     - Current channel
   * - ``[23:12]``
     - ``flow_class``
     - Flow class of the packet (section 4.2)
   * - ``[11:8]``
     - ``event``
     - Current event code
   * - ``[7]``
     - ``Z``
     - Zero flag
   * - ``[6]``
     - ``C``
     - Carry flag
   * - ``[5]``
     - ``N``
     - Negative flag
   * - ``[4]``
     - ``V``
     - Overflow flag
   * - ``[3]``
     - ``end_of_packet``
     - 1 when the current offset is at or past ``length``
   * - ``[2:1]``
     - ``port``
     - Ingress port
   * - ``[0]``
     - ``flow_valid``
     - Parser's flow-valid bit

5.2 Entries and matching
------------------------

The program store holds two banks, 0 and 1, of 512 entries each. An entry
holds a 112-bit value, a 112-bit mask, a 96-bit action and a valid bit. A
mask bit of 1 compares the key bit with the value bit, and a mask bit of 0
matches either key bit. Every search names one bank and is matched against
the entries of that bank alone. It hits the lowest-numbered valid entry of
the bank that matches, and returns its action. A search that matches no
valid entry of its bank misses. Every entry of both banks is invalid after
reset.

5.3 Action
----------

An action is 96 bits, laid out as in the table below.

.. list-table::
   :header-rows: 1
   :widths: 14 20 66

   * - Bits
     - Field
     - Meaning
   * - ``[95:84]``
     - ``next_state``
     - State for the next search, or the return state of a call
   * - ``[83:72]``
     - ``next_channel``
     - Channel for goto and call. 0xFFF names the flow channel.
   * - ``[71:68]``
     - ``next_event``
     - Event code for the next search
   * - ``[67:66]``
     - ``chan_op``
     - Channel operation (table below)
   * - ``[65:63]``
     - ``seek_op``
     - Data control (section 6.5)
   * - ``[62:49]``
     - ``seek_amount``
     - Unsigned seek amount
   * - ``[48:44]``
     - ``opcode``
     - Operation (section 5.4)
   * - ``[43:38]``
     - ``dest``
     - Destination operand address
   * - ``[37:32]``
     - ``src_a``
     - First source operand address
   * - ``[31:26]``
     - ``src_b``
     - Second source operand address
   * - ``[25:2]``
     - ``immediate``
     - 24-bit immediate
   * - ``[1:0]``
     - reserved
     - Ignored

The channel operations are encoded as in the table below.

=====  ==========  ===========================================
Value  Name        Effect
=====  ==========  ===========================================
0      STAY        Channel unchanged
1      GOTO        Channel becomes ``next_channel``
2      CALL        Push a frame and enter ``next_channel``
3      RETURN      Pop a frame
=====  ==========  ===========================================

The data control operations are encoded as in the table below. Section 6.5
gives their effect.

=====  ==========
Value  Name
=====  ==========
0      HOLD
1      FORWARD
2      ABSOLUTE
3      L3
4      L4
5      PAYLOAD
6      REGISTER
7      END
=====  ==========

5.4 Operations
--------------

The opcodes are listed in the table below. Codes not listed act as NOP.
Sections 6.6 and 6.7 give the semantics.

=====  =========  ===================================================
Code   Name       Effect
=====  =========  ===================================================
0      NOP        Nothing
1      ADD        dest := a + b
2      SUB        dest := a - b
3      AND        dest := a & b
4      OR         dest := a | b
5      XOR        dest := a ^ b
6      SHL        dest := a << b[4:0]
7      SHR        dest := a >> b[4:0], logical
8      MOV        dest := a
9      CMP        Flags of a - b, no write
10     TST        Flags of a & b, no write
16     KEEP       Verdict keep, ring from the immediate or the hash
17     DROP       Verdict drop
18     SNAP       Snap length from a
19     EVENT      Event record with value a
20     TIMEOUT    Flow timeout from a and the immediate
21     FINISH     End the packet after this result
=====  =========  ===================================================

Here *a* and *b* are the 32-bit values of the operands at ``src_a`` and
``src_b``.

5.5 Operand space
-----------------

Operand addresses are 6 bits, as the table below shows. Reads of a source
return the value it had before the current result was applied.

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - Address
     - Name
     - Read value
   * - 0x00-0x0F
     - F0-F15
     - Flow registers of the packet's flow context. Read 0 with a null
       context.
   * - 0x10-0x1F
     - T0-T15
     - Thread registers, cleared at the start of each packet
   * - 0x20-0x23
     - G0-G3
     - Packet status registers, cleared at the start of each packet and
       copied to the trailer
   * - 0x24-0x2F
     - G4-G15
     - Shared globals, the ``GLOBAL`` registers
   * - 0x30
     - IMM
     - ``immediate`` sign-extended to 32 bits
   * - 0x31
     - WINDOW_HIGH
     - Key ``data[63:32]``, window bytes 0 to 3 with byte 0 most significant
   * - 0x32
     - WINDOW_LOW
     - Key ``data[31:0]``, window bytes 4 to 7
   * - 0x33
     - LENGTH
     - ``length``
   * - 0x34
     - OFFSET
     - Current offset
   * - 0x35
     - L3
     - ``l3_offset``
   * - 0x36
     - L4
     - ``l4_offset``
   * - 0x37
     - PAYLOAD
     - ``payload_offset``
   * - 0x38
     - PORT
     - Ingress port
   * - 0x39
     - TIME_LOW
     - ``arrival_time[31:0]``
   * - 0x3A
     - TIME_HIGH
     - ``arrival_time[63:32]``
   * - 0x3B
     - CLASS
     - Flow class
   * - 0x3C
     - SEARCHES
     - Searches of this packet so far, the current one included
   * - 0x3D-0x3F
     - none
     - 0

Values narrower than 32 bits are zero-extended. The writable destinations are
F0-F15, T0-T15 and G0-G3. A write to any other address is discarded, and so
is a write to F0-F15 with a null context.

5.6 Program updates
-------------------

One bank is active (``STATUS.ACTIVE_BANK``), and the other is the standby
bank. A thread takes the active bank with its packet and names that bank in
every search of the packet, so each packet runs one program from start to
verdict. A swap (``COMMAND.SWAP``) makes the standby bank active. The bank that was active stays in use by the threads
that took it until ``STATUS.SWAP_DONE`` is set, and is called the old bank
until then.

Software writes one entry at a time through the staging registers of section
9.4. The ``ENTRY_COMMAND`` write copies the staged bank (``ENTRY_INDEX.BANK``),
index, value, mask and action, and sets ``STATUS.ENTRY_BUSY`` until the
update is done. A WRITE stores value, mask and action and sets the valid bit.
An INVALIDATE clears the valid bit. An update changes its own bank only.

An update of the active bank, or of the old bank during a swap, is ordered.
Every search of that bank is ordered either wholly before or wholly after the
update. A search ordered before sees the old value, mask, action and valid
bit, and one ordered after sees the new ones. No search sees an entry half
written, and none misses an entry because it is being replaced. Searches
pause for a few cycles while an ordered update is written.

Any other update is a standby update. It is written at once, and no search
waits for it, so the standby bank can be loaded at full rate under traffic.
No thread searches the standby bank, and a search of the other bank sees
nothing of the update. The table below gives what the searches of each bank
see of an update.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Update
     - Searches of its bank
     - Searches of the other bank
     - Searches paused
   * - Ordered
     - The whole old or the whole new entry, in search order
     - Nothing of the update
     - A few cycles
   * - Standby
     - None run while it is written, and every later one sees the new entry
     - Nothing of the update
     - None

A new program is loaded into the standby bank and made active by a swap, so
no packet sees a mix of two programs. The threads that took the old bank
finish their packets with it.

The barrier (``COMMAND.BARRIER``) takes a snapshot of the threads that hold a
packet in the cycle the command takes effect. ``STATUS.BARRIER_DONE`` and
``IRQ_STATUS.BARRIER_DONE`` are set once each of these threads has ended its
packet. A barrier with no busy thread completes at once. A barrier written
while another is pending replaces it with a new snapshot, and one completion
is reported. The active bank can also be rewritten in place under traffic, by
invalidating the entries of the old program, issuing a barrier, waiting for
it, and then writing the new entries.

5.7 Program banks
-----------------

The program store holds two banks, 0 and 1. Each bank holds a whole program,
as listed in the table below. One bank is active and the other is the
standby bank. Software loads the standby bank while traffic runs on the
active one, and a swap makes the loaded program active for every later packet
with no gap in service. No packet sees parts of two programs.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Held per bank
     - Registers
   * - 512 entries with their valid bits and actions
     - ``ENTRY_*`` staging with ``ENTRY_INDEX.BANK``
   * - Class table (entry and new-flow channel and state per class)
     - ``CLASS_ENTRY[b][c]``, ``CLASS_NEW_FLOW[b][c]``
   * - Default verdict and program number
     - ``PROGRAM[b]``
   * - Search budget
     - ``SEARCH_BUDGET[b]``

The globals G4 to G15, ``RING_SELECT``, ``DEFAULT_TIMEOUT`` and every other
register are shared by both banks.

A thread takes the active bank in the cycle in which it takes its packet and
keeps it until the packet's verdict. Every search of the packet names that
bank, and the class entry, the new-flow table, the default verdict and the
search budget of the packet come from it. The bank is reported in the
trailer, and the bank and its program number in every event record of the
packet (section 8.3).

Flow contexts carry the program number of the program that last wrote them
(section 7.1). A context whose number differs from that of the thread's bank
is taken as a new flow's, so a program with other state encodings restarts
every flow cleanly on its first packet, and one with the same number
continues them (section 6.1).

A swap is written as ``COMMAND.SWAP``. The active bank flips once no entry
update is in progress, and the swap is done (``STATUS.SWAP_DONE``) once the
flip has reached every engine and no thread holds a packet on the old bank.
Section 9.3.1 gives the steps, the writes a pending swap refuses, and the
outcome wherever a swap meets a hand-off, a retirement, an entry update, a
barrier or a reset. Every engine takes the flip in the same cycle, and the
packets of one flow are handed off one at a time in arrival order, so a
flow's packets change bank once for each swap, in arrival order.

6 Execution
===========

6.1 Thread start
----------------

A packet is handed to a thread with its flow context, or with a null context
when ``flow_valid`` is 0. Each engine holds a copy of ``STATUS.ACTIVE_BANK``
that follows it one cycle later. A thread takes the engine's copy as its bank
*b* in the cycle it takes the packet, and keeps it until the packet's verdict.
Every search of the packet is made in bank *b*, and the class table, program
number, default verdict and search budget of the packet are those of bank
*b*. The thread starts in the state given in the table below, where *c* is
the packet's class index.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Start value
   * - Channel, state
     - ``CLASS_ENTRY[b][c]``
   * - Event
     - 1 (start of packet)
   * - Flags Z, C, N, V
     - 0
   * - Offset
     - 0
   * - Stack
     - Empty, flow layer not entered
   * - F0-F15
     - From the context, or 0 when the context restarts or is null
   * - T0-T15, G0-G3
     - 0
   * - Searches
     - 0
   * - Snap length
     - ``length``
   * - Verdict
     - None given

The thread restarts the flow's context when the context is new (the flow
cache created it, section 7.2), or when the packet has a context whose
program number differs from ``PROGRAM[b].NUMBER``. A restarted context has
the channel and state of ``CLASS_NEW_FLOW[b][c]``, depth 0, frames zero and
F0-F15 zero, and keeps the timeout it was handed. Any other context is used
as handed over. A null context acts as a restarted context that is never
saved. A restart by program number alone leaves the trailer's ``new_flow``
flag clear.

6.2 Applying a result
---------------------

The thread issues a search with the key of section 5.1 and waits for its
result. A miss ends the packet with reason NO_MATCH, and nothing of that
search is applied. A hit applies the action in the order below. Every step
reads the values that held before step 1.

1. The operands ``src_a`` and ``src_b`` are read.
2. The stack check of section 6.3 is made. A result that fails it ends the
   packet with reason STACK, and none of steps 3 to 5 is applied.
3. The operation is performed (sections 6.6 and 6.7).
4. The data control moves the offset (section 6.5).
5. The state, channel, event and stack are updated (sections 6.3 and 6.4).

After step 5 the packet ends with reason FINISH if the opcode is FINISH.
Otherwise it ends with reason BUDGET if ``SEARCH_BUDGET[b]`` of the thread's
bank *b* is nonzero and the number of searches of the packet has reached it. Otherwise the next search
is issued.

6.3 Channels and stack
----------------------

The stack holds up to four frames of 24 bits, each a channel and a state. Its
depth *D* starts at 0. The table below gives the effect of each channel
operation. Each sets the event to ``next_event``.

.. list-table::
   :header-rows: 1
   :widths: 14 26 60

   * - Operation
     - Stack check
     - Effect
   * - STAY
     - none
     - State := ``next_state``
   * - GOTO
     - none
     - Channel := ``next_channel``, state := ``next_state``. A goto to 0xFFF
       has no special meaning.
   * - CALL
     - *D* < 4
     - Push (channel, ``next_state``). Channel := ``next_channel``,
       state := 0. A call to 0xFFF enters the flow channel (section 6.4).
   * - RETURN
     - *D* > 0
     - Pop a frame into channel and state.

A result that fails the stack check is a stack error.

6.4 Flow channel
----------------

The flow context saves a channel, a state, a depth *d* (0 to 3) and up to
three frames, so that a packet can end inside a layer called from the flow
layer and the next packet of the flow resumes there. A call to channel 0xFFF
proceeds as follows:

1. The call fails the stack check, and the packet ends with reason STACK,
   when the flow layer is already active, or when *D* + 1 + *d* > 4.
2. The caller's frame (channel, ``next_state``) is pushed. The new depth is
   recorded as the flow base *b*.
3. The saved frames are pushed, ``frames[0]`` first, so that
   ``frames[d-1]`` is on top.
4. Channel and state become the context's saved channel and state.

The flow layer is active from this call until a RETURN pops the caller's
frame (a RETURN at depth *b*), which leaves it. The context then saves the
channel that executed the RETURN, that result's ``next_state``, and depth
0. After the flow layer has been left, a later call to 0xFFF enters it again
from these saved values.

When the packet ends for any reason while the flow layer is active, the
context saves the current channel and state (the values after the last
applied result) and the frames above the caller's frame. ``frames[0]`` is
the frame at depth *b* + 1 and *d* = *D* - *b*. When the packet ends without
having entered the flow layer, the saved channel, state, depth and frames are
left as they were.

A null context behaves as a new context of the packet's class in the
thread's bank (section 6.1) that is never saved.

6.5 Data control
----------------

The offset is an unsigned 14-bit value. Every operation below saturates at
16,383. The offset may lie past ``length``, in which case the window reads
zeros and ``end_of_packet`` is 1. The table below gives the new offset. Here
*A* is ``seek_amount``.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Operation
     - New offset
   * - HOLD
     - Unchanged
   * - FORWARD
     - offset + *A*
   * - ABSOLUTE
     - *A*
   * - L3, L4, PAYLOAD
     - The parse offset + *A*
   * - REGISTER
     - *a*\ ``[13:0]`` + *A*, with *a* the value of ``src_a``
   * - END
     - ``length``. The packet does not end until a result ends it.

6.6 ALU
-------

The ALU works on 32-bit values. ADD to MOV write the result to ``dest``. CMP
and TST only set the flags. Every ALU opcode (1 to 10) sets the flags as the
table below shows, and every other opcode leaves them unchanged. Z is 1 when
the 32-bit result is zero, and N is bit 31 of the result.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Opcodes
     - C and V
   * - ADD
     - C is the carry out of bit 31. V is 1 when *a* and *b* have the same
       sign and the result has the other.
   * - SUB, CMP
     - The result is *a* + ~\ *b* + 1. C is its carry out, 1 when there is
       no borrow. V is 1 when *a* and *b* differ in sign and the result
       differs in sign from *a*.
   * - AND, OR, XOR, SHL, SHR, MOV, TST
     - C = 0, V = 0

6.7 Actions
-----------

The actions act as in the table below. A later KEEP or DROP overrides an
earlier one in the same packet.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Opcode
     - Effect
   * - KEEP
     - Verdict keep. The ring is ``immediate[3:0]``, or bits ``[3:0]`` of the
       symmetric hash when ``immediate[4]`` is 1. Smaller configurations use
       the low bits of the hash only; an immediate that names a ring the
       configuration does not have gives a record that is dropped as
       ``ring_unknown`` (section 8.4).
   * - DROP
     - Verdict drop.
   * - SNAP
     - Snap length := *a* clamped to the range 64 to ``length``. A frame
       shorter than 64 bytes is captured whole.
   * - EVENT
     - An event record (section 8.3) with value *a* is sent to the ring
       ``RING_SELECT[3:0]``. Its state, channel and event are those of the
       key of this search.
   * - TIMEOUT
     - Context timeout := (*a* zero-extended to 48 bits) shifted left by
       min(``immediate[4:0]``, 16), in ns. No effect with a null context.
   * - FINISH
     - The packet ends after this result.

6.8 End of a packet
-------------------

A packet ends for one of the reasons in the table below. When one result
meets several, the first listed applies.

====  ==========  ====================================================
Code  Reason      Cause
====  ==========  ====================================================
1     NO_MATCH    A search missed
3     STACK       A stack error
0     FINISH      FINISH opcode
2     BUDGET      The search budget was reached
4     FILL        The flow context could not be read (section 7.4)
====  ==========  ====================================================

Codes 5 to 7 are never produced.

The verdict is the last KEEP or DROP of the packet, with ``explicit_verdict``
set. Without one it is ``PROGRAM[b].DEFAULT_KEEP`` of the thread's bank *b*,
with ``explicit_verdict`` clear, and a packet kept so goes to ring 0 with
``ring_from_hash`` clear. Reasons STACK and FILL always give drop with
``explicit_verdict`` clear. A kept packet is captured with
``captured_length`` = min(snap length, ``length``). The verdict carries the
thread's bank, which the capture trailer reports in its ``bank`` flag, and
every event record of the packet carries the bank and the bank's program number.
A packet that ends with reason FILL never reached a thread and reports bank
0.

The thread holds its verdict and its retirement until every packet buffer
read made for its windows has returned, so no read reaches a packet after
its cells are released. Prefetches not yet issued when the packet ends are
cancelled.

6.9 Context write-back
----------------------

When a packet with a flow context ends, its context is written back to the
cache with the fields below:

* channel, state, depth and frames as section 6.4 gives
* F0-F15 as last written
* the timeout as last set
* ``last_seen`` := the packet's ``arrival_time``
* the program number := ``PROGRAM[b].NUMBER`` of the thread's bank *b*, as it
  stands when the context is written back

A packet that ends with reason FILL never had a context, and writes none.

7 Flow table
============

7.1 Layout in memory
--------------------

The table starts at ``TABLE_BASE`` (bits ``[7:0]`` taken as zero) and holds
2^\ ``TABLE_SIZE`` records of 128 bytes, 64K to 4M. Two adjacent records form
a bucket of 256 bytes. The table below gives the addressing.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Quantity
     - Value
   * - Buckets
     - 2^(``TABLE_SIZE`` - 1)
   * - Bucket of a flow
     - Table hash bits ``[TABLE_SIZE-2:0]``
   * - Bucket address
     - base + bucket x 256
   * - Record address (way 0 or 1)
     - base + bucket x 256 + way x 128
   * - Flow index
     - bucket x 2 + way
   * - Cache slice
     - bucket ``[1:0]``

A record is the 1,024-bit structure in the table below, stored as section
1.1 gives. Bytes 0 to 63 form the first beat of the record and bytes 64 to
127 the second. The byte column gives the bytes that hold each field, and
fields above byte 69 that are not byte-aligned share bytes with their
neighbours. A record with ``valid`` = 0 is empty, whatever its other bits
hold.

.. list-table::
   :header-rows: 1
   :widths: 16 10 14 60

   * - Bits
     - Bytes
     - Field
     - Content
   * - ``[1023]``
     - 127
     - ``valid``
     - 1 for a flow
   * - ``[1022:1019]``
     - 127
     - ``program_number``
     - Program number of the bank whose thread last wrote the context
       (section 5.7)
   * - ``[1018:722]``
     - 90-127
     - ``key``
     - Flow key of section 4.4 (``src_addr`` ``[1018:891]``,
       ``dst_addr`` ``[890:763]``, ``src_port`` ``[762:747]``,
       ``dst_port`` ``[746:731]``, ``protocol`` ``[730:723]``,
       ``ipv6`` ``[722]``)
   * - ``[721:658]``
     - 82-90
     - ``last_seen``
     - Arrival time of the last packet that ended with this context
   * - ``[657:646]``
     - 80-82
     - ``state``
     - Saved state
   * - ``[645:634]``
     - 79-80
     - ``channel``
     - Saved channel
   * - ``[633:632]``
     - 79
     - ``depth``
     - Saved frames, 0 to 3
   * - ``[631:608]``
     - 76-78
     - ``frames[2]``
     - Channel ``[631:620]``, state ``[619:608]``
   * - ``[607:584]``
     - 73-75
     - ``frames[1]``
     - Channel ``[607:596]``, state ``[595:584]``
   * - ``[583:560]``
     - 70-72
     - ``frames[0]``
     - Channel ``[583:572]``, state ``[571:560]``
   * - ``[559:512]``
     - 64-69
     - ``timeout``
     - Timeout in ns
   * - ``[511:0]``
     - 0-63
     - F15-F0
     - F\ *i* in bits ``[32i+31:32i]``, bytes 4\ *i* to 4\ *i* + 3

7.2 Lookup and contexts
-----------------------

A packet with ``flow_valid`` = 1 looks up its key in the cache. When no line
holds the key, the bucket is read from memory (a fill) and the key is
matched against both records. A packet is given the context in the cache
line for its key, which is one of the following:

* the context left by the previous packet of the flow
* the record found in memory
* a new context, when the flow has no record and one is inserted (section
  7.3), or when the context has expired.

A new context is handed to the thread with channel, state, depth, frames
and F0-F15 all 0, timeout ``DEFAULT_TIMEOUT`` and program number 0. The
thread then starts it with the ``CLASS_NEW_FLOW[b][c]`` frame as channel and
state, where *b* is the thread's bank and *c* the class index of the packet
(section 6.1). The trailer of that packet has ``new_flow`` set. A context
that a thread restarts only because its program number differs from that of
the thread's bank is not new in this sense, and its packet's ``new_flow``
stays 0.

A context has expired at time *t* when ``t - last_seen > timeout``, with the
subtraction in 64-bit unsigned arithmetic and the 48-bit timeout
zero-extended. When a packet takes a context that has expired at the packet's
``arrival_time``, the context is ended with a flow-end record of reason
HANDOFF and replaced by a new context in the same line and way. This check is
made for every packet that takes a context, whether its line was a hit or
was just filled. It is not made for a context created for the same packet.
A flow whose packets are further apart than its timeout therefore always
starts afresh, whether its line stayed in the cache or not.

7.3 Fill resolution and insertion
---------------------------------

When a fill returns, each line waiting on it resolves against the two
records as follows:

1. Lines whose key matches a valid record in a way not held by another line
   take that record. Every line is matched before any is inserted.
2. The remaining lines are inserted in the arrival order of their first
   packets. A line takes the lowest empty way not held by a line. Failing
   that, it takes the lowest way that is not held by a line and holds a
   record that has expired at the reference time and that no line of the
   bucket is waiting for. The expired flow gets a flow-end record of reason
   RECLAIM.
3. A line that finds no way becomes transient. It serves its flow while
   packets reference it and is dropped without write-back when the last of
   them ends. Its packets have ``transient`` set in their trailers, and the
   slice counts ``insert_fail``. A packet of the flow that comes after the
   line is dropped starts with a new context.

The reference time of a slice is the ``arrival_time`` of its oldest packet
accepted but not yet looked up, or the block time when there is none.
Because it depends on when the fill returns, a model must accept either
outcome for a way whose record expires between the arrival of the packet that
caused the fill and the return of the fill.

Replacement is free. Any line that no packet references and no fill waits on
may be evicted, so a model must accept either outcome for a way whose flow
may still have a line.

The flow index of a transient context is bucket x 2. A packet without a flow
context has flow index all ones (0xFFFFFF in the trailer, 0xFFFFFFFF in event
records).

7.4 Memory transactions and ordering
------------------------------------

The cache writes a line back when it is evicted or flushed and was changed
since it was filled. Inserted lines always count as changed, and so does a
line to which a packet has written its context back (section 6.9), whatever
the values written. The memory
transactions obey the rules in the table below, which a bus monitor can
check.

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Rule
     - Statement
   * - M1
     - No read of a bucket is issued while a write to that bucket awaits its
       response.
   * - M2
     - No write to a bucket is issued while a read of that bucket is
       outstanding. No cached line of a bucket is evicted, flushed or
       scanned away while a fill of that bucket is outstanding.
   * - M3
     - At most one read of a bucket is outstanding. All the packets that miss
       on a bucket while its fill is outstanding share that fill.
   * - M4
     - At most one write to a record is outstanding.

A read is outstanding from its address handshake to its last data beat. A
write is outstanding from its address handshake or its first data beat,
whichever is first, to its response.

An error response to a fill ends every packet waiting on it with reason FILL
and drop, and leaves its lines invalid. The slice counts ``fill_error``, the
block counts ``fill_error_verdict`` once per packet and ``flow_bus_error``
once per burst, and ``IRQ_STATUS.FLOW_BUS_ERROR`` is set. An error response to
a write is counted in ``writeback_error`` and ``flow_bus_error`` and sets the
same status bit. The write still counts as complete for rule M1.

7.5 Table clear
---------------

``COMMAND.TABLE_CLEAR`` writes zeros to every bucket of the configured table,
one 4-beat write per bucket, in any order. Lines still in the cache are
invalidated without write-back. ``STATUS.CLEAR_BUSY`` is 1 until every write
has its response and every line of the cache has been invalidated. Then ``STATUS.CLEAR_DONE`` and ``IRQ_STATUS.CLEAR_DONE``
are set. Memory contents are not trusted after power-up, so software must
clear the table before the first enable and after any change of base or size.

7.6 Cache flush
---------------

``COMMAND.CACHE_FLUSH`` writes back every changed line and then invalidates
the whole cache. Lines that packets reference and lines waiting for a fill
are waited for. Transient lines are dropped. While the flush runs, lookups
are held, so packets wait in the port queues. ``STATUS.FLUSH_BUSY`` is 1
until the cache is empty and every write-back has its response. Then
``STATUS.FLUSH_DONE`` and ``IRQ_STATUS.FLUSH_DONE`` are set. A flush is
required before the table base or size is changed. Without it, lines of the
old table are later written back at the same bucket and way offsets from
the new base.

7.7 Aging scanner
-----------------

The scanner runs while ``CTRL.ENABLE`` is 1 and ``SCAN_INTERVAL`` is
nonzero. It visits buckets 0, 1, 2 and onwards, wrapping at the end of the
table, starting no more than one visit per ``SCAN_INTERVAL`` cycles. It
restarts from bucket 0 after reset and after a table clear. A visit reads the
bucket as a fill does, under rules M1 to M3, and then acts as follows:

* A valid record in a way that no line holds, and that has expired at the
  slice's reference time, is deleted (a record of zeros is written) and
  reported with a flow-end record of reason SCANNER.
* A line of the bucket that no packet references, that waits for no fill and
  is not transient, and whose context has expired at the reference time, is
  deleted the same way, invalidated and reported.

The scanner never ends a flow that a packet in flight would have continued.
Visits of buckets in different cache sets can be outstanding at the same
time, up to one per set and limited by the slice's fill entries. A visit to a
bucket whose fill is outstanding, or to a set that has a visit outstanding,
waits and is issued again once that fill has resolved, so no bucket is
skipped. A visit that cannot issue its read waits, so the sweep time of
section 12.4 is a minimum. Each visit reads four beats, so with one read data
channel a sweep takes at least 4 x buckets cycles whatever the interval.

A visit is in progress from the cycle in which the scanner starts it until
its bucket has been resolved, every deletion it made has been answered by
the flow memory and every flow-end record it produced has been handed to
capture (section 8). ``STATUS.READY`` is 0 while any visit is in progress
(section 9.3).

7.8 Flow-end records
--------------------

Every flow ended by hand-off expiry, reclaim or the scanner gets one flow-end
record, sent to the ring ``RING_SELECT[11:8]`` (section 8.3). The slice
counts it in ``flow_end``. Expiries at hand-off are also counted in
``expired``. A transient line dropped after its last packet, and a context
lost at reset, get no record.

8 Capture
=========

8.1 Verdict release
-------------------

Packets of one port are released in sequence order. A kept packet is offered
to capture, and a dropped packet frees its cells. The kept packets of one port
are therefore offered to capture in sequence order. Packets of different
ports are released in any order relative to each other.

Port *p* releases on lane *p* mod 2, kept packets on the lane's capture side
and dropped ones on its release side. A packet leaves its lane within *R*
cycles once its own verdict and the verdict of every older packet of its port
have been taken, where

   *R* = 2\ *S* + 4 + *L* *N*

Only cycles in which every capture and release lane of the verdict unit is
ready are counted, so the bound holds under any back-pressure. *S* is the
number of verdict sources, one per engine and one for packets that end
without a thread, *L* is the number of ports that share a lane, and *N* is
the number of packet IDs per port. The table below gives the figures of the
two configurations.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15

   * - Term
     - Full
     - Proof
   * - Verdict sources *S*
     - 5
     - 2
   * - Ports per lane *L*
     - 2
     - 1
   * - Packet IDs per port *N*
     - 512
     - 8
   * - Release bound *R*
     - 1,038
     - 16

The bound follows from the arbitration of the verdict unit. Each source has
an input register of two entries, and each port's table takes one verdict a
cycle from the sources, round robin. A verdict can therefore be handed in to
the second entry of a source, behind a verdict of the same source that has
not been taken. The verdict ahead is taken within *S* cycles, and the
waiting verdict within *S* more, since every other source can be served
first. Every open verdict is thus written to the table within 2\ *S* + 1
cycles. The table is read in sequence order, one slot a cycle, into the
port's outcome queue of four entries, and each lane serves the queue heads
of its *L* ports round robin. The oldest open packet of a port therefore
leaves its queue within 2\ *S* + 3 + *L* cycles, and the packet *k* places
after it within 2\ *S* + 3 + *L* (*k* + 1) cycles, because the table read
runs ahead of a lane that takes one packet of the port in every *L* cycles.
At most *N* packets of a port are open, so the newest leaves the queue
within 2\ *S* + 3 + *L* *N* cycles, and the lane register passes it on one
cycle later.

The unit proof of the release bound (``make formal``, ``verdict.bound``)
holds *R* at the proof size. At full size *R* is checked in simulation on one
packet slot of each port in the top-level tests, and the longest wait built
so far, by ``unit/verdict_bound`` (``make test``), is 1,037 cycles.

8.2 Rings
---------

A ring has a data area and a descriptor area in host memory, each a power of
two in size and aligned to it. Its data area holds records, and its
descriptor area holds one 16-byte descriptor per record. The host consumes
records in descriptor order and returns space by advancing the read pointers
``DATA_READ`` and ``DESC_READ``. Every pointer is a byte count that runs
freely modulo 2^32. The offset of a pointer *P* within an area of size *S* is
*P* mod *S*.

8.3 Records
-----------

A record is one of the three kinds in the table below. Its length is always a
multiple of 32 bytes.

.. list-table::
   :header-rows: 1
   :widths: 15 10 20 55

   * - Kind
     - Code
     - Length
     - Content
   * - Capture
     - 0
     - *L* + 32
     - Frame bytes 0 to ``captured_length`` - 1, zeros up to *L*, then the
       trailer. *L* is ``captured_length`` rounded up to a multiple of 32.
   * - Event
     - 1
     - 32
     - Event record
   * - Flow-end
     - 2
     - 64
     - Flow-end record

The 32-byte trailer is laid out as in the table below.

.. list-table::
   :header-rows: 1
   :widths: 15 12 22 51

   * - Bits
     - Bytes
     - Field
     - Content
   * - ``[255:224]``
     - 28-31
     - ``G3``
     - G3 at the end of the packet
   * - ``[223:192]``
     - 24-27
     - ``G2``
     - G2
   * - ``[191:160]``
     - 20-23
     - ``G1``
     - G1
   * - ``[159:128]``
     - 16-19
     - ``G0``
     - G0
   * - ``[127:64]``
     - 8-15
     - ``mac_time``
     - MAC timestamp
   * - ``[63:40]``
     - 5-7
     - ``flow_index``
     - Flow index (section 7.3)
   * - ``[39:26]``
     - 3-4
     - ``wire_length``
     - ``length``
   * - ``[25:12]``
     - 1-3
     - ``captured_length``
     - Frame bytes in the record
   * - ``[11:10]``
     - 1
     - ``port``
     - Ingress port
   * - ``[9]``
     - 1
     - ``new_flow``
     - A new context was created for this packet
   * - ``[8]``
     - 1
     - ``transient``
     - The context is transient
   * - ``[7]``
     - 0
     - ``flow_valid``
     - Parser's flow-valid bit
   * - ``[6]``
     - 0
     - ``explicit_verdict``
     - The verdict came from KEEP
   * - ``[5:3]``
     - 0
     - ``reason``
     - End reason (section 6.8)
   * - ``[2]``
     - 0
     - ``ring_from_hash``
     - The ring came from the symmetric hash
   * - ``[1]``
     - 0
     - ``bank``
     - Program bank of the thread that ran the packet, 0 for a packet
       that ended with reason FILL
   * - ``[0]``
     - 0
     - reserved
     - 0

The 32-byte event record is laid out as in the table below.

.. list-table::
   :header-rows: 1
   :widths: 15 12 22 51

   * - Bits
     - Bytes
     - Field
     - Content
   * - ``[255:192]``
     - 24-31
     - ``arrival_time``
     - Packet arrival time
   * - ``[191:160]``
     - 20-23
     - ``flow_index``
     - Flow index
   * - ``[159:128]``
     - 16-19
     - ``value``
     - Value of ``src_a``
   * - ``[127:116]``
     - 14-15
     - ``state``
     - State of the search
   * - ``[115:104]``
     - 13-14
     - ``channel``
     - Channel of the search
   * - ``[103:100]``
     - 12
     - ``event_code``
     - Event of the search
   * - ``[99:96]``
     - 12
     - ``program_number``
     - Program number of the thread's bank
   * - ``[95:85]``
     - 10-11
     - ``packet``
     - Packet ID
   * - ``[84:83]``
     - 10
     - ``port``
     - Ingress port
   * - ``[82:81]``
     - 10
     - reserved
     - 0
   * - ``[80]``
     - 10
     - ``bank``
     - Program bank of the thread
   * - ``[79:64]``
     - 8-9
     - ``seq``
     - Sequence number
   * - ``[63:0]``
     - 0-7
     - reserved
     - 0

The 64-byte flow-end record is laid out as in the table below.

.. list-table::
   :header-rows: 1
   :widths: 15 12 22 51

   * - Bits
     - Bytes
     - Field
     - Content
   * - ``[511:384]``
     - 48-63
     - ``src_addr``
     - Key of the ended flow
   * - ``[383:256]``
     - 32-47
     - ``dst_addr``
     -
   * - ``[255:240]``
     - 30-31
     - ``src_port``
     -
   * - ``[239:224]``
     - 28-29
     - ``dst_port``
     -
   * - ``[223:216]``
     - 27
     - ``protocol``
     -
   * - ``[215]``
     - 26
     - ``ipv6``
     -
   * - ``[214:212]``
     - 26
     - reserved
     - 0
   * - ``[211:208]``
     - 26
     - ``program_number``
     - Its program number
   * - ``[207:176]``
     - 22-25
     - ``flow_index``
     - Flow index of the ended context
   * - ``[175:112]``
     - 14-21
     - ``last_seen``
     - Its last-seen time
   * - ``[111:100]``
     - 12-13
     - ``state``
     - Its saved state
   * - ``[99:88]``
     - 11-12
     - ``channel``
     - Its saved channel
   * - ``[87:86]``
     - 10
     - ``reason``
     - 0 HANDOFF, 1 SCANNER, 2 RECLAIM
   * - ``[85:80]``
     - 10
     - reserved
     - 0
   * - ``[79:48]``
     - 6-9
     - ``reg0``
     - Its F0
   * - ``[47:0]``
     - 0-5
     - reserved
     - 0

8.4 Admission
-------------

Each record is admitted to its ring or dropped when it is offered. The checks
below are made in order. The first that fails drops the record and counts it
in the ring counter named with it.

1. The ring's ``ENABLE`` is 0 (``disabled``).
2. The data area or the descriptor area has no room (``ring_full``).
3. The on-chip staging has no room (``overload``).

A record that names a ring number the configuration does not have is dropped
before these checks and counted in the block counter ``ring_unknown``. Only a
configuration with fewer than 16 rings has such numbers.

With data area size *S*, write pointer *W*, read pointer *R*, record length
*n* and *o* = *W* mod *S*, the record needs a skip *k* = *S* - *o* when
*o* + *n* > *S*, and *k* = 0 otherwise. The data area has room when
``(W + k + n - R) mod 2^32 <= S``. The descriptor area of size *Sd* has room
when ``(Wd + 16 - Rd) mod 2^32 <= Sd``. An admitted record is placed at
offset (*o* + *k*) mod *S*, and then *W* grows by *k* + *n* and *Wd* by 16.
The skipped bytes are not written and no descriptor covers them. A record
longer than *S* is never admitted. A record that is dropped does not stop a
later, smaller one from being admitted. Whether a record meets ``overload``
depends on timing, so a model must accept it for any record.

A read pointer ahead of the write pointer (``R - W`` in 1 to 2\ :sup:`31`
modulo 2\ :sup:`32`) is a software error, and the ring is then treated as
full.

The ring counts every admitted record in ``record``. A kept packet whose
record is dropped has its cells freed at once. At most one record per ring is
admitted in a cycle. When both capture lanes offer a record for the same ring
in one cycle, the second is taken a cycle later. Admission never waits for
the host bus, so capture never holds up verdicts or ingress for longer than
that cycle.

8.5 Block writes
----------------

Admitted records are copied into 4 KB blocks that follow the data area's
4 KB boundaries. A record may span two or more blocks. A block is written
when the write pointer has passed its end (the block is full, or its rest was
skipped at the end of the area), when the ring has admitted nothing for
``BLOCK_IDLE`` cycles while the block holds bytes not yet written, and when
the ring drains. A block write is one burst of 64-byte beats from the first
beat holding bytes not yet written to the last beat holding record bytes. Its strobes are set for
exactly the record bytes written for the first time. A block never written
before and filled completely is therefore one 64-beat burst with every
strobe set. Every record byte, the zero fill of a capture record included, is
written exactly once per pass through the area.

8.6 Descriptors
---------------

The descriptor of a record is 16 bytes, laid out as in the table below.

.. list-table::
   :header-rows: 1
   :widths: 15 12 22 51

   * - Bits
     - Bytes
     - Field
     - Content
   * - ``[127:96]``
     - 12-15
     - ``data_offset``
     - Offset of the record in the data area, below *S*
   * - ``[95:80]``
     - 10-11
     - ``record_length``
     - Record length in bytes
   * - ``[79:78]``
     - 9
     - ``kind``
     - Record kind (section 8.3)
   * - ``[77]``
     - 9
     - ``phase``
     - Phase bit
   * - ``[76:64]``
     - 8-9
     - reserved
     - 0
   * - ``[63:0]``
     - 0-7
     - reserved
     - 0

Descriptor *j* of the ring (counting from 0 at enable) is written at
descriptor base + (16\ *j* mod *Sd*). Its phase bit is 1 in the first pass
through the area after enable and toggles at every wrap, so it is
1 - (floor(16\ *j* / *Sd*) mod 2). Descriptors are written in record order.
A descriptor write is a single-beat burst that carries one to four
descriptors of one 64-byte aligned beat, with strobes set for their bytes
only. The descriptor of a record is written only after the response of every
block write of the ring that carries bytes of this record or of an earlier
record. The host therefore never sees a descriptor before
its record is complete in memory.

8.7 Ring interrupts
-------------------

A descriptor counts as delivered when its write has its response. ``RING_IRQ``
bit 0 of a ring is set when the number of descriptors delivered since it was
last cleared reaches ``IRQ_COUNT``, or when ``IRQ_TIMER`` cycles have passed
since the first descriptor delivered after it was last cleared. A value of 0
turns the count or the timer off. Writing 1 to the bit clears it, restarts the
count at 0 and stops the timer.

8.8 Enable, disable and drain
-----------------------------

Writing ``RING_CTRL.ENABLE`` from 0 to 1 sets the four pointers ``DATA_WRITE``,
``DESC_WRITE``, ``DATA_READ`` and ``DESC_READ`` to 0 and the phase to 1,
clears ``RING_STATUS.IDLE`` and ``RING_STATUS.CONFIG_REJECTED``, and opens the
ring to admission. Writing it from 1 to 0 stops admission. The records
already admitted are then written, block and descriptors, and once every
response has returned ``RING_STATUS.IDLE`` and ``IRQ_STATUS.RING_IDLE`` are
set. A ring uses its base registers with the bits below its area size taken
as zero.

9 Registers
===========

9.1 Access rules
----------------

Every access is a 32-bit word at an address that is a multiple of 4. The
table below gives the response to each kind of access. A read returns 0
whenever its response is SLVERR.

.. list-table::
   :header-rows: 1
   :widths: 55 15 30

   * - Access
     - Response
     - Effect
   * - Read or write of a defined register as its access allows
     - OKAY
     - As described
   * - Address not defined, or not a multiple of 4
     - SLVERR
     - None
   * - Write to a read-only register
     - SLVERR
     - None
   * - Read of a write-only register
     - OKAY
     - Returns 0
   * - Write of a value that is out of range, or at a time this section
       forbids
     - SLVERR
     - None

Reserved bits of a defined register read 0 and ignore writes. Byte lanes
whose ``wstrb`` bit is 0 are not written. A RW register keeps its old bits in
them (a ``TIME_HI`` load takes the current high word of the block time there),
and W1, W1C and WO registers see 0 in them. Range checks apply to the word
that results. Access types are RO (read-only), RW (read and write), WO
(write-only), W1 (write 1 to start, reads 0) and W1C (write 1 to clear).

9.2 Block registers
-------------------

The block registers are listed in the table below. Every reset value is
given in hexadecimal.

.. list-table::
   :header-rows: 1
   :widths: 14 22 8 14 42

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 4A4D0100
     - Block identifier
   * - 0x0004
     - ``CTRL``
     - RW
     - 00000000
     - [0] ENABLE
   * - 0x0008
     - ``STATUS``
     - RO
     - 00000001
     - [0] READY, [1] CLEAR_DONE, [2] FLUSH_DONE, [3] BARRIER_DONE,
       [4] ENTRY_BUSY, [5] CLEAR_BUSY, [6] FLUSH_BUSY, [7] SWAP_PENDING,
       [8] SWAP_DONE, [9] ACTIVE_BANK
   * - 0x000C
     - ``COMMAND``
     - W1
     - n/a
     - [0] TABLE_CLEAR, [1] CACHE_FLUSH, [2] BARRIER, [3] SWAP
   * - 0x0010
     - ``IRQ_STATUS``
     - W1C
     - 00000000
     - [0] CLEAR_DONE, [1] FLUSH_DONE, [2] BARRIER_DONE, [3] FLOW_BUS_ERROR,
       [4] HOST_BUS_ERROR, [5] CONFIG_REJECTED, [6] RING_IDLE,
       [7] SWAP_DONE, [8] SWAP_REJECTED, [9] BANK_REJECTED
   * - 0x0014
     - ``IRQ_ENABLE``
     - RW
     - 00000000
     - Same bits as ``IRQ_STATUS``
   * - 0x001C
     - ``RING_SELECT``
     - RW
     - 00000000
     - [3:0] event ring, [11:8] flow-end ring
   * - 0x0020
     - ``SCAN_INTERVAL``
     - RW
     - 00000000
     - [31:0] cycles per scanner visit, 0 for off
   * - 0x0024
     - ``BLOCK_IDLE``
     - RW
     - 00000000
     - [31:0] idle cycles before a partial block is written
   * - 0x0028
     - ``DEFAULT_TIMEOUT_LO``
     - RW
     - 00000000
     - Timeout of new contexts, bits [31:0], in ns
   * - 0x002C
     - ``DEFAULT_TIMEOUT_HI``
     - RW
     - 00000000
     - [15:0] timeout bits [47:32]
   * - 0x0030
     - ``TIME_INCREMENT``
     - RW
     - 02155555
     - Block time step per cycle, unsigned 8.24 fixed point in ns
   * - 0x0034
     - ``TIME_LO``
     - RW
     - 00000000
     - Read: block time [31:0]. Write: staged low word.
   * - 0x0038
     - ``TIME_HI``
     - RW
     - 00000000
     - Read: high word latched by the last ``TIME_LO`` read. Write: load.
   * - 0x0040
     - ``TABLE_BASE_LO``
     - RW
     - 00000000
     - Table base [31:0], bits [7:0] read 0 and are taken as zero
   * - 0x0044
     - ``TABLE_BASE_HI``
     - RW
     - 00000000
     - Table base [63:32]
   * - 0x0048
     - ``TABLE_SIZE``
     - RW
     - 00000010
     - [4:0] log2 of the records, 16 to 22
   * - 0x0110 + 4(\ *g* - 4)
     - ``GLOBAL[g]``
     - RW
     - 00000000
     - *g* = 4 to 15. Value of G\ *g*
   * - 0x0200
     - ``ENTRY_INDEX``
     - RW
     - 00000000
     - [8:0] entry to update, [16] BANK of the entry
   * - 0x0204 + 4\ *i*
     - ``ENTRY_VALUE[i]``
     - RW
     - 00000000
     - *i* = 0 to 3. Value bits [32i+31:32i]. Word 3 holds [111:96] in
       bits [15:0].
   * - 0x0214 + 4\ *i*
     - ``ENTRY_MASK[i]``
     - RW
     - 00000000
     - *i* = 0 to 3. Mask bits, laid out as ``ENTRY_VALUE``
   * - 0x0224 + 4\ *i*
     - ``ENTRY_ACTION[i]``
     - RW
     - 00000000
     - *i* = 0 to 2. Action bits [32i+31:32i]
   * - 0x0230
     - ``ENTRY_COMMAND``
     - WO
     - n/a
     - [0] WRITE, [1] INVALIDATE
   * - 0x0400 + 0x200\ *b*
     - ``PROGRAM[b]``
     - RW
     - 00000000
     - *b* = 0 or 1. [3:0] NUMBER, the program number of bank *b*.
       [8] DEFAULT_KEEP, the verdict of a packet that ends without one.
   * - 0x0404 + 0x200\ *b*
     - ``SEARCH_BUDGET[b]``
     - RW
     - 00000000
     - [15:0] searches per packet, 0 for no limit
   * - 0x0480 + 0x200\ *b* + 8\ *c*
     - ``CLASS_ENTRY[b][c]``
     - RW
     - 00000000
     - *c* = 0 to 15. [23:12] channel, [11:0] state at packet start
   * - 0x0484 + 0x200\ *b* + 8\ *c*
     - ``CLASS_NEW_FLOW[b][c]``
     - RW
     - 00000000
     - [23:12] channel, [11:0] state of a new context

The last four rows are the settings of program bank *b* (section 5.7). The
other addresses from 0x0400 to 0x07FC are not defined.

9.3 Control, status and commands
--------------------------------

The status bits have the meanings in the table below.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - ``STATUS`` bit
     - Meaning
   * - READY
     - ``CTRL.ENABLE`` is 0, no accepted packet remains in the block, no
       frame is being received, no scanner visit is in progress and no flow
       memory transaction is outstanding. The table may be cleared and its
       base and size changed.
   * - CLEAR_DONE
     - The last table clear has completed. Cleared when a clear starts.
   * - FLUSH_DONE
     - The last cache flush has completed. Cleared when a flush starts.
   * - BARRIER_DONE
     - The last barrier has completed. Cleared when a barrier starts.
   * - ENTRY_BUSY
     - A program store update is in progress.
   * - CLEAR_BUSY
     - A table clear is in progress.
   * - FLUSH_BUSY
     - A cache flush is in progress.
   * - SWAP_PENDING
     - A swap has been accepted and has not completed.
   * - SWAP_DONE
     - The last swap has completed. Cleared when a swap is accepted.
   * - ACTIVE_BANK
     - The active program bank, 0 after reset.

READY is 0 in the first two cycles in which ``CTRL.ENABLE`` is 0, because a
frame or a scanner visit can still start in them. Otherwise it rises one cycle
after the last of its conditions is met.

A write is refused with SLVERR, and has no effect at all, in the cases of the
table below.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Register
     - Refused when
   * - ``COMMAND``
     - TABLE_CLEAR is set and READY is 0, or TABLE_CLEAR and CACHE_FLUSH are
       both set, or either is set while CLEAR_BUSY or FLUSH_BUSY is 1
   * - ``CTRL``
     - ENABLE is set while CLEAR_BUSY is 1
   * - ``TABLE_BASE_LO``, ``TABLE_BASE_HI``, ``TABLE_SIZE``
     - READY is 0, or CLEAR_BUSY or FLUSH_BUSY is 1, or (``TABLE_SIZE``) the
       word is outside 16 to 22
   * - ``ENTRY_COMMAND``
     - ENTRY_BUSY is 1, both bits are set, ``ENTRY_INDEX`` [8:0] is not
       below the number of entries, or WRITE is set while a swap is pending
       and ``ENTRY_INDEX.BANK`` is the old bank
   * - ``PROGRAM[b]``, ``CLASS_ENTRY[b][c]``, ``CLASS_NEW_FLOW[b][c]``
     - A swap is pending and *b* is the old bank
   * - ``DATA_SIZE``, ``DESC_SIZE``
     - The word is outside 12 to 30 (data) or 8 to 24 (descriptors)

A BARRIER is never refused. A SWAP never makes a write fail, and is handled
as section 9.3.1 gives. A ``COMMAND`` or ``ENTRY_COMMAND`` write of 0 has no
effect and gets OKAY. ``IRQ_STATUS`` bits are set by the events in the
table below and stay set until software writes 1 to them.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - ``IRQ_STATUS`` bit
     - Set when
   * - CLEAR_DONE
     - A table clear completes
   * - FLUSH_DONE
     - A cache flush completes
   * - BARRIER_DONE
     - A barrier completes
   * - FLOW_BUS_ERROR
     - A flow memory response is an error
   * - HOST_BUS_ERROR
     - A host write response is an error
   * - CONFIG_REJECTED
     - A ring register write is rejected (section 9.5)
   * - RING_IDLE
     - Any ring's ``IDLE`` bit rises
   * - SWAP_DONE
     - A swap completes
   * - SWAP_REJECTED
     - A ``COMMAND`` write sets SWAP while a swap is pending
   * - BANK_REJECTED
     - A write to the old bank of a pending swap is refused

The block time counts in ns with 24 fraction bits. It is 0 in the first
cycle after reset and grows by ``TIME_INCREMENT`` in every cycle after it.
Reads return its integer part, which takes each carry out of the fraction
one cycle late, so in the cycle after a carry it reads 1 below the integer
part of the exact sum. A
``TIME_LO`` read returns bits [31:0] and latches bits [63:32] of the same
cycle for the next ``TIME_HI`` read. A ``TIME_HI`` write loads the block time
with the written high word and the low word last written to ``TIME_LO``, all
64 bits in one cycle, and clears the fraction.

9.3.1 Bank swap
~~~~~~~~~~~~~~~

A swap makes the standby program bank active for the packets handed off after
it, with traffic running (section 5.7). ``COMMAND.SWAP`` is accepted when
SWAP_PENDING is 0. The accepted write sets SWAP_PENDING and clears SWAP_DONE,
and the bank that was active is the old bank until SWAP_DONE rises. The swap
then completes in two steps:

1. The active bank flips in the first cycle, from the accepting write on, in
   which ENTRY_BUSY is 0 and no ``ENTRY_COMMAND`` is accepted. ACTIVE_BANK
   shows the new bank from the next cycle, which with no entry update in
   progress is the cycle of the write's response.
2. Each engine takes the new bank one or more cycles after the flip.
   SWAP_DONE and ``IRQ_STATUS.SWAP_DONE`` are set, and SWAP_PENDING cleared,
   in the cycle after the first one in which every engine holds the new bank
   and no thread holds a packet on the old bank. The old bank is then the
   standby bank.

An entry update of the standby bank is written at once, without ordering
against searches, because no thread searches that bank. An update of the
active bank, or of the old bank of a pending swap, is ordered as section 5.6
gives. Before the flip the new bank is still the standby bank, so its updates
are not ordered, and the flip waits for them. A write of ``PROGRAM``,
``SEARCH_BUDGET`` or a class register of either bank takes effect in the cycle
of its response. The table below gives the writes that a pending swap changes.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Write while a swap is pending
     - Outcome
   * - ``PROGRAM``, ``CLASS_ENTRY`` or ``CLASS_NEW_FLOW`` of the old bank
     - Refused with SLVERR, no effect, ``IRQ_STATUS.BANK_REJECTED`` set
   * - ``ENTRY_COMMAND`` WRITE with ``ENTRY_INDEX.BANK`` the old bank
     - Refused with SLVERR, no effect, ``IRQ_STATUS.BANK_REJECTED`` set
   * - ``ENTRY_COMMAND`` INVALIDATE with ``ENTRY_INDEX.BANK`` the old bank
     - Accepted, ordered against searches
   * - ``SEARCH_BUDGET`` of the old bank
     - Accepted, takes effect at once
   * - ``COMMAND`` with SWAP set
     - SWAP is ignored and ``IRQ_STATUS.SWAP_REJECTED`` set. The other bits
       act as usual and give the response, also when they are refused.

The table below gives what a swap does where it meets other activity.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Swap meets
     - Behaviour
   * - Hand-off
     - A thread takes its engine's bank in the cycle in which it takes its
       packet. A packet handed off before the flip reaches its engine runs
       on the old bank, one handed off later on the new bank.
   * - Retirement
     - A thread holds its bank until its packet's verdict. SWAP_DONE waits
       for the last thread on the old bank, including one that a late engine
       gave the old bank after the flip.
   * - Entry update
     - The flip waits for an update in progress, and no update starts in the
       flip cycle. An ``ENTRY_COMMAND`` accepted in the cycle in which the
       flip is due delays the flip until its update is done.
   * - Barrier
     - Independent. A barrier can be issued and complete while a swap is
       pending, and its snapshot holds threads of either bank.
   * - Reset
     - Ends a pending swap. Bank 0 is active, SWAP_PENDING and SWAP_DONE
       are 0, and the entries of both banks are invalid.

9.4 Program store staging
-------------------------

The staging registers ``ENTRY_INDEX``, ``ENTRY_VALUE``, ``ENTRY_MASK`` and
``ENTRY_ACTION`` read back as written. They are copied when an
``ENTRY_COMMAND`` is accepted, so they may be rewritten while ENTRY_BUSY is 1.
They serve both banks, and ``ENTRY_INDEX.BANK`` selects the bank of the
entry. One update of either bank is in progress at a time. The program store
itself cannot be read. Section 5.6 gives the update rule, and section 9.3.1
the ordering of each bank.

9.5 Ring registers
------------------

Ring *r* has the registers in the table below at 0x1000 + 64\ *r* plus the
offset. Offset 0x3C is not defined.

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 12 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``RING_CTRL``
     - RW
     - 00000000
     - [0] ENABLE
   * - 0x04
     - ``RING_STATUS``
     - RO
     - 00000001
     - [0] IDLE, [1] CONFIG_REJECTED
   * - 0x08
     - ``DATA_BASE_LO``
     - RW
     - 00000000
     - Data area base [31:0]
   * - 0x0C
     - ``DATA_BASE_HI``
     - RW
     - 00000000
     - Data area base [63:32]
   * - 0x10
     - ``DATA_SIZE``
     - RW
     - 0000000C
     - [4:0] log2 bytes, 12 to 30
   * - 0x14
     - ``DESC_BASE_LO``
     - RW
     - 00000000
     - Descriptor area base [31:0]
   * - 0x18
     - ``DESC_BASE_HI``
     - RW
     - 00000000
     - Descriptor area base [63:32]
   * - 0x1C
     - ``DESC_SIZE``
     - RW
     - 00000008
     - [4:0] log2 bytes, 8 to 24
   * - 0x20
     - ``DATA_READ``
     - RW
     - 00000000
     - Host data read pointer
   * - 0x24
     - ``DESC_READ``
     - RW
     - 00000000
     - Host descriptor read pointer
   * - 0x28
     - ``DATA_WRITE``
     - RO
     - 00000000
     - Data write pointer *W*, advanced at admission
   * - 0x2C
     - ``DESC_WRITE``
     - RO
     - 00000000
     - Descriptor write pointer *Wd*, advanced at admission
   * - 0x30
     - ``IRQ_COUNT``
     - RW
     - 00000000
     - [15:0] descriptors per interrupt, 0 for off
   * - 0x34
     - ``IRQ_TIMER``
     - RW
     - 00000000
     - [31:0] cycles, 0 for off
   * - 0x38
     - ``RING_IRQ``
     - W1C
     - 00000000
     - [0] descriptor interrupt pending

The base and size registers configure the ring, and the base registers read
back as written. A write to one of them while
the ring's ENABLE is 1 or its IDLE is 0 is rejected. So is a write of
``RING_CTRL`` that sets ENABLE while IDLE is 0. A rejected write has no
effect, gets SLVERR, sets ``RING_STATUS.CONFIG_REJECTED`` and
``IRQ_STATUS.CONFIG_REJECTED``, and increments the ``config_rejected``
counter. The read pointers, interrupt settings and ``RING_IRQ`` may be written
at any time.

9.6 Counters
------------

Counters are 32-bit, read-only, wrap at 2^32, and are cleared by reset only.
Every event is counted, also when several events of one counter fall in the
same cycle.
The groups are listed in the table below. Within a group the counters follow
at consecutive words, in the order given.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Base
     - Counters
   * - 0x2000 + 32\ *p*
     - Port *p*: ``accepted``, ``runt``, ``giant``, ``bad_fcs``, ``no_cell``,
       ``no_id``, ``disabled``, ``resync``
   * - 0x2080 + 32\ *e*
     - Engine *e*: ``finished``, ``kept``, ``dropped``, ``default_verdict``,
       ``no_match``, ``budget``, ``stack_error``, ``event_record``
   * - 0x2100 + 32\ *s*
     - Slice *s*: ``hit``, ``miss``, ``insert_fail``, ``flow_end``,
       ``expired``, ``fill_error``, ``writeback_error``, ``stall``
   * - 0x2200 + 16\ *r*
     - Ring *r*: ``record``, ``ring_full``, ``overload``, ``disabled``
   * - 0x2300
     - ``flow_bus_error``, ``host_bus_error``, ``fill_error_verdict``,
       ``no_flow``, ``config_rejected``, ``ring_unknown``

The counters not defined elsewhere count the events in the table below.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Counter
     - Event
   * - ``finished``
     - A packet ends in the engine, for any reason except FILL
   * - ``kept``, ``dropped``
     - Such a packet ends with keep or with drop
   * - ``default_verdict``
     - Such a packet takes ``PROGRAM[b].DEFAULT_KEEP`` of its bank as its
       verdict
   * - ``no_match``, ``budget``, ``stack_error``
     - Such a packet ends with reason NO_MATCH, BUDGET or STACK
   * - ``event_record``
     - An EVENT action, whether its record is admitted or not
   * - ``hit``
     - A lookup finds its key in a valid line
   * - ``miss``
     - A lookup does not, and waits for a fill of its own or a shared one
   * - ``stall``
     - A cycle in which a slice holds a lookup because every line of its set
       is referenced or waiting for a fill
   * - ``no_flow``
     - A packet with ``flow_valid`` = 0 is handed to a thread
   * - ``ring_unknown``
     - A record names a ring number that the configuration does not have,
       and is dropped

10 Contention and ordering
==========================

The table below gives the outcome wherever requests can meet on one address
or resource. "Free" means that any order may occur and a model must accept
each.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - Packets of one flow
     - They run one at a time in arrival order, on any ports, under any stall
       and however many frames arrive while one of them waits. Each starts
       from the context its predecessor wrote back, or from a new context
       when section 7.2 says so.
   * - Last beats on two ports in one cycle
     - The lower port is earlier in arrival order.
   * - Packets of different flows
     - Execution and verdict order are free. Release is in sequence order
       per port.
   * - Records in one ring
     - Capture records of one port appear in sequence order. Event records of
       one packet appear in execution order. All other orders are free.
   * - Reads and writes of one bucket
     - Rules M1 to M4 of section 7.4.
   * - Several new flows on one fill
     - Matching first, then insertion in arrival order (section 7.3).
   * - Cache line replacement
     - Free among the lines that no packet references and no fill waits on
       (section 7.3).
   * - Scanner and packets on one flow
     - The scanner skips referenced, pending and transient lines and ages
       against the slice's reference time (section 7.7).
   * - Flush and lookups
     - Lookups are held until the flush completes (section 7.6).
   * - Table clear or table change and traffic
     - Refused unless READY is 1 (section 9.3).
   * - Program update and searches
     - Each search sees the whole old or the whole new entry (section 5.6).
   * - Staging writes during an update
     - Allowed. The update uses the values copied at its command.
   * - Configuration write and traffic
     - A write to ``PROGRAM``, ``SEARCH_BUDGET`` or the class registers of
       the active bank, or to ``RING_SELECT``, ``DEFAULT_TIMEOUT`` or
       ``GLOBAL``, applies to every packet accepted after the cycle in which
       the write's response is presented. A packet in flight may see the old value throughout, the new
       value throughout, or the old value up to some search and the new one
       after it. One operand read returns the whole old or the whole new
       32-bit value.
   * - Flow cache settings
     - The flow cache keeps its own copy of ``TABLE_BASE_LO``,
       ``TABLE_BASE_HI``, ``TABLE_SIZE``, ``SCAN_INTERVAL``,
       ``DEFAULT_TIMEOUT_LO``, ``DEFAULT_TIMEOUT_HI`` and ``CTRL.ENABLE``,
       loaded one cycle after the register. It uses a
       written value from the cycle after the one in which the write's
       response is first presented. A TABLE_CLEAR written in the next access
       after a base or size write clears the new table. The scanner starts
       and stops one cycle after ``CTRL.ENABLE`` changes, so a visit can start
       in the second cycle in which ENABLE is 0, which READY allows for
       (section 9.3). The row above holds unchanged for the timeout, because a packet accepted after the response reaches
       the flow cache many cycles later. Commands, their busy and done bits
       and the block time are not delayed.
   * - ``CTRL.ENABLE`` and frames
     - Section 3.1.
   * - Block time write and expiry
     - The new time applies from the cycle after the ``TIME_HI`` write.
       Writing a time earlier than a flow's ``last_seen`` makes the flow
       expired, because the unsigned difference wraps.
   * - Read and write of one register in one cycle
     - The read returns the value before the write.
   * - Status event and W1C write in one cycle
     - The bit stays set. This holds for ``IRQ_STATUS`` and ``RING_IRQ``.
   * - Counter event and read in one cycle
     - The read returns the value before or after the event.
   * - Ring configuration and traffic
     - Configuration writes are rejected until the ring is disabled and
       drained (section 9.5).
   * - Read pointer write and admission
     - A pointer write applies to admissions after the cycle in which its
       response is presented. Earlier admissions may use either value.
   * - Descriptor and record data
     - A descriptor is written after the responses of every block write
       that carries its record or an earlier one (section 8.6).
   * - Barrier and hand-off
     - Packets handed off after the barrier command are not waited for.
   * - Swap and hand-off, retirement, entry update, barrier or reset
     - Section 9.3.1.
   * - Standby bank writes and searches
     - No search reads the standby bank, so its writes are not ordered
       against searches (section 9.3.1).

11 Reset and mode changes
=========================

11.1 Reset
----------

The block has one clock domain and one reset. A reset clears all control
state, discards every packet in the block, loses the cache contents, and
returns every register to its reset value. Lines changed since their fill are
lost, so software flushes the cache before a planned reset. Reset makes
program bank 0 active, ends a pending swap, invalidates every entry of both
banks and clears the program registers of both banks. The first cycle
after reset is the first cycle in which the synchronized reset is high. It
starts at the second rising edge of ``clk`` after ``rst_n`` rises. The table
below gives what each port does.

.. list-table::
   :header-rows: 1
   :widths: 18 38 44

   * - Port
     - During reset
     - From the first cycle after reset
   * - Ingress
     - ``tready`` = 0, no beat taken
     - ``tready`` = 1. Each port is in RESYNC (section 3.1), then drops
       frames as disabled until ``CTRL.ENABLE`` is set.
   * - Flow memory
     - ``awvalid``, ``wvalid``, ``arvalid``, ``bready``, ``rready`` = 0
     - No request until a packet, the scanner or a command needs one.
   * - Host
     - ``awvalid``, ``wvalid``, ``bready`` = 0
     - No request until a ring is enabled and admits a record.
   * - Register slave
     - ``awready``, ``wready``, ``arready``, ``bvalid``, ``rvalid`` = 0
     - ``awready``, ``wready`` and ``arready`` = 1, so an access presented in
       this cycle is accepted in it.
   * - Interrupts
     - 0
     - 0 until a source is set.

11.2 Reset of the block alone
-----------------------------

The MACs need not be reset with the block, because every port resynchronizes
on the next ``tlast``. A frame in progress on a port at reset is lost without
a count. The AXI peers are different, because a response to a request issued
before reset cannot be told apart from one issued after. A reset with any
flow memory or host transaction outstanding must therefore reset those
slaves as well. A reset of the block alone is safe once READY is 1, no flush
or clear is in progress, and every ring is IDLE. An AXI4-Lite access in
progress at reset gets no response, and its write may or may not have
happened before the registers were reset.

11.3 Enable and disable
-----------------------

Setting ``CTRL.ENABLE`` puts every port through RESYNC, so the next frame or
frame tail on each port is discarded and counted in ``resync``. It also starts
the scanner. Clearing ``CTRL.ENABLE`` makes the ports drop new frames, while
packets already accepted run to their verdicts and records. The scanner
stops after its current visit. Rings are enabled and disabled separately
(section 8.8).

11.4 Table change
-----------------

Software changes the table base or size, and brings up the table after
power-up, in the order below:

1. Clear ``CTRL.ENABLE`` and wait for ``STATUS.READY``.
2. Issue CACHE_FLUSH and wait for FLUSH_DONE (not needed after reset).
3. Write ``TABLE_BASE_LO``, ``TABLE_BASE_HI`` and ``TABLE_SIZE``.
4. Issue TABLE_CLEAR and wait for CLEAR_DONE.
5. Set ``CTRL.ENABLE``.

11.5 Ring change
----------------

Software reconfigures a ring by clearing its ENABLE, waiting for IDLE, writing
its bases and sizes, and setting ENABLE again. The read pointers restart at 0
with the write pointers.

12 Stated figures
=================

12.1 Search loop
----------------

A thread issues its next search at most 12 cycles after its previous one when
the new window lies in the first 256 bytes of the frame or in the two beats
held past the last window. This is a target, measured by ``make test`` over
every search of the top-level tests. A window elsewhere in the frame needs a
packet buffer read, and the loop grows by the far-seek latency. That figure is
measured by ``make test``, see the results in the README.

An engine issues one search per cycle. A thread whose new window needs no read
is issued in the cycle its window is ready, ahead of the engine's other ready
threads, which are served round robin. Threads whose reads return in the same
cycle therefore do not lengthen its loop. After eight such issues in a row
that passed over a waiting thread, the next issue goes to a waiting thread,
taken round robin. A thread that waits alone is therefore passed over at most
eight times in a row. This can lengthen a near loop only when near loops take
the engine's issue in eight cycles in a row.

12.2 Per-flow packet rate
-------------------------

Packets of one flow never run at once, so one flow carries at most one packet
per dispatch-to-retire time. For a program path of *n* searches this time is
*H* + 12\ *n* cycles when every window is near, where *H* is the hand-off and
retirement overhead. *H* is measured by ``make test``. Line rate therefore
needs traffic spread over many flows.

12.3 Insert failures against table load
---------------------------------------

With one hash and two ways, a new flow fails to insert when both ways of its
bucket are taken. With *n* live flows hashed evenly over *m* buckets
(2\ *m* records, load α = *n* / 2\ *m*), the flows per bucket are close to
Poisson with mean λ = 2α. The fraction of flows left without a way is:

   f(α) = (λ - 2 + (2 + λ) e^(-λ)) / λ

The table below gives the values of this formula. ``make test`` measures the
curve, and the README gives the measured values.

==============  ================
Load α          Flows not stored
==============  ================
1/8             0.9%
1/4             3.3%
1/2             10.4%
3/4             18.7%
==============  ================

12.4 Scanner sweep time
-----------------------

A full sweep takes buckets x ``SCAN_INTERVAL`` cycles, or longer when memory
is busy. The table below gives it at 480 MHz (2.083 ns per cycle) per cycle of
``SCAN_INTERVAL``, and for an interval of 256 cycles.

===========  =========  ===========  =============  ===============
TABLE_SIZE   Records    Buckets      Per cycle      Interval 256
===========  =========  ===========  =============  ===============
16           64K        32,768       68.3 us        17.5 ms
17           128K       65,536       136.5 us       35.0 ms
18           256K       131,072      273.1 us       69.9 ms
19           512K       262,144      546.1 us       139.8 ms
20           1M         524,288      1.09 ms        279.6 ms
21           2M         1,048,576    2.18 ms        559.2 ms
22           4M         2,097,152    4.37 ms        1.12 s
===========  =========  ===========  =============  ===============

12.5 Verdict bound
------------------

With ``SEARCH_BUDGET[b]`` = *B* > 0 in both banks, every accepted packet reaches its verdict
within *T* cycles of its acceptance, where

   *T* = *T0* + 4\ *M* + *N* (*B* *S* + *H*)

with the terms below.

* *T0* is the fixed parse and queue-merge latency from the last beat to
  lookup, measured by ``make test``.
* *M* is the longest flow memory response time in cycles, from a request
  becoming valid to its last response. A fill may wait once each for a free
  fill entry, a write-back buffer entry and the response of a write to its
  bucket before its own round trip.
* *N* is the number of packet IDs, 4 x 512 = 2,048, which bounds the packets
  in the block. Each port and slice queue holds all 512 packets of its port,
  so no queue is ever full. In the worst case every other packet belongs to
  the same flow and runs ahead of this one.
* *S* is the longest time between two searches of one thread, 12 cycles
  plus the far-seek latency.
* *H* is the hand-off and retirement overhead of section 12.2.

With *B* = 0 a program can loop for ever and no bound holds. At the proof size
the same formula applies with the figures of that configuration.

12.6 Capture throughput
-----------------------

The host write bus carries one 64-byte beat per cycle, 245.8 Gb/s at
480 MHz. A kept 1,500-byte frame makes a 1,536-byte record of 24 beats and at
least a quarter of a descriptor beat, so 200 Gb/s of such frames on the wire
takes 83.1% of the beats. The capture target is 200 Gb/s of kept 1,500-byte
frames with no record dropped, and 90% of the cycles with a W beat accepted
when more is offered than the bus carries, both with a 1 us write response.

``make test`` (``unit/capdma``) measures both in a window of 30,000 cycles
after a warm-up of 4,000, with ``wready`` held at 1 and every response 480
cycles after its last beat. Each cycle of the window is put down to one cause
in the table below. A cycle without a W beat goes to the first stage, from the
host port back, that holds nothing for the next one. The copy engine is
counted on its own as well, because its gaps reach the bus later through the
staging buffer.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18

   * - Cycles of the window
     - 200 Gb/s, one ring
     - 400 Gb/s, four rings
   * - W beat of record data
     - 82.2%
     - 98.5%
   * - W beat of descriptors
     - 1.7%
     - 1.5%
   * - No W beat, staging read of a burst already issued
     - 2.6%
     - 0
   * - No W beat, no write ID or address slot
     - 1.3%
     - 0
   * - No W beat, copy engine waits for packet data
     - 1.6%
     - 0
   * - No W beat, block still filling
     - 10.6%
     - 0
   * - No W beat, staging full, copy held, between records or no record
     - 0
     - 0
   * - Copy engine writes two 32-byte units
     - 82.2%
     - 98.9%
   * - Copy engine held by the burst or release queue
     - 0
     - 1.1%
   * - Copy engine waits for packet data
     - 17.8%
     - 0

At 200 Gb/s no record is dropped, 197.4 Gb/s of frame bytes reach the host in
the window, and the cycles without a W beat are those of a bus that is not
saturated. At 400 Gb/s the W channel is busy in every cycle and 236.9 Gb/s of
frame bytes reach the host, while the excess is dropped as ``overload``.

In this measurement the packet buffer is a model that takes a read in every
cycle and returns it after a random latency. The figures therefore leave out
the capture read port of the packet buffer, which needs two banks free of
ingress writes in one cycle. Because of the random latency, the 200 Gb/s
figures of the two simulators differ by up to 0.1%.

12.7 Window read latency
------------------------

A window that lies outside the beats a thread holds is read from the packet
buffer, one beat per read. The latency of such a read runs from the cycle the
engine's read is taken to the cycle its beat is returned. For a read with no
earlier read of the same engine outstanding it is made up of the parts in the
table below, at full size.

=====================  ========  ================================
Part                   Cycles    Bound from
=====================  ========  ================================
Pipeline               5         Fixed
Cell list lookup       0 to 18   Round robin over nine requesters
Bank wait              0 to 24   Urgent reads, cell hand-out
Total                  5 to 47
=====================  ========  ================================

A read past the first cell looks up the packet's cell list, unless the read
before it on the same port used the same cell. The list of a port is shared
round robin by the four engines, the capture port and the four release lanes,
and ingress takes it for one cycle at the start of each cell. A frame holds at
least two beats, so in any *n* cycles a port starts at most *n* / 2 + 1
cells. In 18 cycles at most ten are therefore taken by ingress and eight by
the other requesters, and the lookup is granted within 18 cycles.

Ingress writes win every bank, because the MACs cannot be held. The capture
port reads on banks free of writes, and engine reads share what is left. An
engine read refused for four cycles becomes urgent. From the next cycle the
capture port leaves its bank alone and urgent reads are served first, round
robin, so the read waits only for writes to its bank and for at most three
urgent reads of other engines. The 24-cycle bank wait therefore holds if no
bank is written in more than 16 of any 21 cycles, because the read is then
granted within 16 + 3 + 1 cycles of becoming urgent.

The order in which the free list hands out cells keeps the writes to a bank
below that rate (section 3.2). In cycle *t*, port *p* is offered a cell that
starts at bank *t* + 4\ *p* (mod 16, at full size). The stash refills never
take from a class whose head is offered in that cycle or the next, so they do
not change the offered cells. A port takes at most one beat a cycle, and the
beats of a cell go to consecutive banks. Counted without the wrap at 16, the
bank of every beat of port *p* is therefore at most 4\ *p* above the cycle in
which the beat was taken, and every cell starts above the last bank of the
cell before it. The banks of a port's beats rise, so a port takes a beat for a
given bank at most once in 16 cycles, except that a cell that pauses below the
bank can be followed at once by a cell that starts on it.

The time from taking a beat to writing it varies by at most 20 cycles. While
a port has four beats in its window their banks differ, because they rise by
less than 16 from the oldest to the newest, so one of them is written in every
cycle and a beat enters the window within four cycles. In the window a beat waits at most four cycles for each older beat and
four for itself, because the port has the first claim on the banks once in
four cycles. Of five beats of one port for one bank, the first is taken before
the cell of the second, which starts at most on the second's bank, and the
fifth lies at least 48 banks higher. They are therefore taken at least 49
cycles apart and written at least 29 cycles apart, so a port writes a bank at
most four times in any 21 cycles, and the four ports at most 16 times.

The argument holds under two conditions. Every cell must come from the offer.
A port takes a stash cell only while the class it is offered is empty, which
needs all 512 cells of that start bank to be held by packets, frames and
stashes, and such a cell can start on any bank. The refills spread their takes
over the rows and over the classes of a row, but the start banks modulo four
that are open when a stash has room depend on the timing of the traffic, so
free cells can still gather in a few classes while the buffer is nearly full.
No frame may pause for 13 cycles or more within a cell, because the banks of
the beats in a window can otherwise rise by 16, and two of them then share a
bank. The bound is not established for reads while either condition fails. The
block asserts the 24-cycle bank wait on every read.

The unit test of the packet buffer
(``make build/results/sim/unit/pktbuf.result``) checks the 47-cycle bound on
every such read, and prints the longest bank wait and latency it saw with
every port at line rate and the capture port reading at full rate. It also
returns the cells of two adjacent start banks to the free list in one run and
then sends two-beat frames back to back on all four ports while an engine
reads the upper bank, and it checks the 24-cycle bank wait of that read. Over
the whole test it prints the most writes it saw to one bank in any 21 cycles
and the range of cycles from a beat entering its port's write FIFO to its
write.

12.8 Flow packet rate of a cache slice
--------------------------------------

A slice starts one set-update operation per cycle. A packet with a flow
context takes two of them, its lookup and its retirement. Its context read at
hand-off uses a read port of the data RAM of its own. A slice therefore
carries at most 0.5 flow packets per cycle, and the four slices of the full
configuration at most 2 lookups per cycle, against the 1.24 lookups per cycle
of 64-byte frames at line rate. The target is at least 0.45 flow packets per
cycle per slice when every lookup hits. ``make test`` (unit/flowctx) measures
0.500 flow packets per cycle in each slice of its configuration, under a load
in which every line holds a flow that always has packets waiting.

12.9 Packet records in dispatch
-------------------------------

Dispatch keeps the record of every packet that waits for its flow or for a
thread in one store shared by the cache slices. The store has one bank per
port, addressed by the local part of the packet ID. Each bank is kept in two
copies that are written together, and each copy gives one read port. The
table below gives the store of both configurations.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15

   * - Item
     - Full
     - Proof
   * - Banks
     - 4
     - 2
   * - Records per bank
     - 512
     - 8
   * - Record width (bits)
     - 289
     - 289
   * - RAM bits, both copies
     - 1,183,744
     - 9,248
   * - Write queue per slice (records)
     - 4
     - 4
   * - Writes per bank and cycle
     - 1
     - 1
   * - Reads per bank and cycle
     - 2
     - 2
   * - Reads per slice and cycle
     - 1
     - 1
   * - Read latency (cycles from the grant)
     - 1
     - 1

A slice puts the record of each arrival into a write queue of its own. Each
bank takes one write per cycle, granted round-robin among the slices whose
oldest queued record belongs to it, so a queued record is granted within as
many cycles as there are slices. It is written in the cycle after its grant.
While a slice's queue is full, the slice takes no lookup, and the line events
behind the lookup wait too, so lookups and events keep their order.

A slice reads at most one record per cycle, for a hand-off or for the drain
of a failed fill, and the drain goes first. Each bank grants up to two reads
per cycle, round-robin, so a read waits only when three or more slices read
one bank in the same cycle. The slice that loses asks again in the next
cycle. A read of a record that is queued or granted and not yet written is
held until the record is written. The record is returned in the cycle after
the grant.

Every record is written and read by the slice that owns the packet's line,
and a packet ID is used again only after its packet has left dispatch. Each
ID therefore has at most one queued write, and writes of one ID keep their
order.

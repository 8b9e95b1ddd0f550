=====================================
Geldrop-RDMA Interface Specification
=====================================

The engine
==========

Geldrop-RDMA is a reliable-connection RDMA transport engine for one 200 Gb/s
Ethernet port. It sits between the MAC's streaming interfaces and host memory
and runs on one clock (``clk``, 533 MHz) with a 512-bit datapath. It serves
65,536 queue pairs (QPs) whose state lives in host memory and is cached in a
1,024-entry on-chip context cache. It carries SEND, RDMA WRITE with and
without immediate, RDMA READ, and 64-bit compare-and-swap and fetch-and-add.
Each QP acknowledges and retransmits selectively over a window of 256 packet
sequence numbers (PSNs), and received payload is placed into host memory
cut-through, before the packet's CRC is known.

You see the engine through five interfaces. Frames arrive and leave on two
AXI4-Stream ports. Host memory (context lines, work queues, payload,
completion queues, page tables and MSI targets) is reached through one AXI4
master. Software posts work through a 512-bit AXI4 doorbell slave, in which
one 64-byte write can carry a whole work request, and configures the engine
through a 32-bit AXI4-Lite register slave. Completion events are MSI writes on
the AXI4 master.

This document gives everything that can be observed at those interfaces and
in host memory. It is written so that you can build a reference model and
tests from it without reading the RTL. This version of the engine does not
yet perform every feature specified here, and what it does instead is
listed in `Not built in this version`_. The internal structure is described in
*Geldrop-RDMA Architecture*. Every field layout here matches the shared
package ``gdr_pkg``, which is the source of the RTL's structs.

Conventions
-----------

Numbers written ``0x...`` are hexadecimal. Sizes "KB" are 1,024 bytes.
Fields on the wire are in network byte order: the first byte on the wire is
the most significant byte. Fields in host memory are little endian: byte 0 of
a structure is bits 7:0. Byte offsets in tables count from the start of the
structure named in the table. PSN arithmetic is modulo 2^24. A PSN ``a`` is
*before* ``b`` when ``(b - a) mod 2^24`` is in 1 to 2^23 - 1.
A *tick* is the unit of every time register and time field (see TIMER_TICK
in `Register map`_).

Ports
=====

Every port is synchronous to ``clk``. Inputs are sampled and outputs change
on its rising edge.

.. list-table:: ``gdr_engine`` ports
   :header-rows: 1
   :widths: 30 8 8 54

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Clock, 533 MHz
   * - ``rst_n``
     - in
     - 1
     - Reset, active low, asserted asynchronously, released through a
       synchronizer
   * - ``rx_axis_tvalid``
     - in
     - 1
     - Receive stream valid
   * - ``rx_axis_tready``
     - out
     - 1
     - Receive stream ready
   * - ``rx_axis_tdata``
     - in
     - 512
     - Receive data, frame byte 0 in bits 7:0 of the first beat
   * - ``rx_axis_tkeep``
     - in
     - 64
     - Byte enables
   * - ``rx_axis_tlast``
     - in
     - 1
     - Last beat of the frame
   * - ``rx_axis_tuser``
     - in
     - 1
     - MAC error, meaningful on the last beat only
   * - ``tx_axis_tvalid``
     - out
     - 1
     - Transmit stream valid
   * - ``tx_axis_tready``
     - in
     - 1
     - Transmit stream ready
   * - ``tx_axis_tdata``
     - out
     - 512
     - Transmit data
   * - ``tx_axis_tkeep``
     - out
     - 64
     - Byte enables
   * - ``tx_axis_tlast``
     - out
     - 1
     - Last beat of the frame
   * - ``tx_axis_tuser``
     - out
     - 1
     - Always 0
   * - ``dma_axi_awvalid``, ``dma_axi_awready``
     - out, in
     - 1, 1
     - DMA write address handshake
   * - ``dma_axi_awid``, ``dma_axi_awaddr``, ``dma_axi_awlen``,
       ``dma_axi_awsize``, ``dma_axi_awburst``
     - out
     - 4, 64, 8, 3, 2
     - DMA write address channel
   * - ``dma_axi_wvalid``, ``dma_axi_wready``
     - out, in
     - 1, 1
     - DMA write data handshake
   * - ``dma_axi_wdata``, ``dma_axi_wstrb``, ``dma_axi_wlast``
     - out
     - 512, 64, 1
     - DMA write data channel
   * - ``dma_axi_bvalid``, ``dma_axi_bready``
     - in, out
     - 1, 1
     - DMA write response handshake
   * - ``dma_axi_bid``, ``dma_axi_bresp``
     - in
     - 4, 2
     - DMA write response
   * - ``dma_axi_arvalid``, ``dma_axi_arready``
     - out, in
     - 1, 1
     - DMA read address handshake
   * - ``dma_axi_arid``, ``dma_axi_araddr``, ``dma_axi_arlen``,
       ``dma_axi_arsize``, ``dma_axi_arburst``
     - out
     - 4, 64, 8, 3, 2
     - DMA read address channel
   * - ``dma_axi_rvalid``, ``dma_axi_rready``
     - in, out
     - 1, 1
     - DMA read data handshake
   * - ``dma_axi_rid``, ``dma_axi_rdata``, ``dma_axi_rresp``,
       ``dma_axi_rlast``
     - in
     - 4, 512, 2, 1
     - DMA read data channel
   * - ``db_axi_awvalid``, ``db_axi_awready``
     - in, out
     - 1, 1
     - Doorbell write address handshake
   * - ``db_axi_awid``, ``db_axi_awaddr``, ``db_axi_awlen``,
       ``db_axi_awsize``, ``db_axi_awburst``
     - in
     - 4, 24, 8, 3, 2
     - Doorbell write address channel
   * - ``db_axi_wvalid``, ``db_axi_wready``
     - in, out
     - 1, 1
     - Doorbell write data handshake
   * - ``db_axi_wdata``, ``db_axi_wstrb``, ``db_axi_wlast``
     - in
     - 512, 64, 1
     - Doorbell write data (one record a beat)
   * - ``db_axi_bvalid``, ``db_axi_bready``
     - out, in
     - 1, 1
     - Doorbell write response handshake
   * - ``db_axi_bid``, ``db_axi_bresp``
     - out
     - 4, 2
     - Doorbell write response
   * - ``db_axi_arvalid``, ``db_axi_arready``
     - in, out
     - 1, 1
     - Doorbell read address handshake
   * - ``db_axi_arid``, ``db_axi_araddr``, ``db_axi_arlen``,
       ``db_axi_arsize``, ``db_axi_arburst``
     - in
     - 4, 24, 8, 3, 2
     - Doorbell read address channel
   * - ``db_axi_rvalid``, ``db_axi_rready``
     - out, in
     - 1, 1
     - Doorbell read data handshake
   * - ``db_axi_rid``, ``db_axi_rdata``, ``db_axi_rresp``,
       ``db_axi_rlast``
     - out
     - 4, 512, 2, 1
     - Doorbell read data (always zero)
   * - ``reg_axil_awvalid``, ``reg_axil_awready``, ``reg_axil_awaddr``
     - in, out, in
     - 1, 1, 16
     - Register write address
   * - ``reg_axil_wvalid``, ``reg_axil_wready``, ``reg_axil_wdata``,
       ``reg_axil_wstrb``
     - in, out, in, in
     - 1, 1, 32, 4
     - Register write data
   * - ``reg_axil_bvalid``, ``reg_axil_bready``, ``reg_axil_bresp``
     - out, in, out
     - 1, 1, 2
     - Register write response
   * - ``reg_axil_arvalid``, ``reg_axil_arready``, ``reg_axil_araddr``
     - in, out, in
     - 1, 1, 16
     - Register read address
   * - ``reg_axil_rvalid``, ``reg_axil_rready``, ``reg_axil_rdata``,
       ``reg_axil_rresp``
     - out, in, out, out
     - 1, 1, 32, 2
     - Register read data

Interface protocols
===================

Every channel follows the AXI rules for its kind: a transfer happens in a
cycle where valid and ready are both high, a valid output never waits for
ready, and once valid is high the payload holds until the transfer. The
engine's checkers assert these rules on its outputs, and your bench should
assert them on the inputs it drives.

Receive and transmit streams
----------------------------

One frame is one packet, from the first byte of the Ethernet destination
address to the last byte of the CRC-32 trailer. The MAC delivers no Ethernet
FCS on the stream and adds it on transmit. Byte ``k`` of a beat is
``tdata[8k+7:8k]`` and is present when ``tkeep[k]`` is 1. Every beat except
the last carries 64 bytes (``tkeep`` all ones). The last beat carries 1 to
64 bytes, contiguous from byte 0. The engine drives exactly this shape on
transmit, and the MAC must deliver exactly this shape on receive.

``rx_axis_tuser`` is sampled on the beat with ``tlast`` and marks a frame the
MAC received with an error. Its value on other beats is ignored. The engine
holds ``tx_axis_tuser`` at 0.

The receive port runs at full line rate for frames of any length, including
back-to-back two-beat frames. ``rx_axis_tready`` falls only when the
engine's internal queues are full, and the engine never drops a frame
part-way for lack of buffer space. The one exception is a malformed frame
that ends short of its IP length after its first beat. It holds
``rx_axis_tready`` low for about 4 cycles, plus up to 64 more while the
engine returns the receive cells it had reserved for the missing bytes. Transmit follows ``tx_axis_tready`` on
any beat. The engine never inserts an idle cycle inside a frame on transmit
once its first beat is valid.

DMA master
----------

The DMA master serves nine internal clients. Each client has its own AXI ID,
so the data of one client returns in its request order.

.. list-table:: DMA IDs
   :header-rows: 1
   :widths: 10 20 70

   * - ID
     - Client
     - Traffic
   * - 0
     - ``DMA_CTX``
     - Context fills (one 5-beat read) and write-backs (one 4-beat write)
   * - 1
     - ``DMA_WQE``
     - Send WQE reads
   * - 2
     - ``DMA_TXPAY``
     - Transmit payload reads
   * - 3
     - ``DMA_PLACE``
     - Received payload writes, READ response data and atomic results at
       the requester
   * - 4
     - ``DMA_PTE``
     - Page-table entry reads, one beat each
   * - 5
     - ``DMA_CPL``
     - Completion entries and MSI writes
   * - 6
     - ``DMA_RWQE``
     - Receive WQE reads
   * - 7
     - ``DMA_RDRSP``
     - Reads for outgoing READ responses
   * - 8
     - ``DMA_ATOMIC``
     - Atomic reads and writes

IDs 9 to 15 are never used. The assignment of traffic to IDs is given for
reading traces, and a memory model should not depend on it. The engine
obeys these rules, and your memory model can assert them:

* ``AxSIZE`` is always 6 (64 bytes a beat) and ``AxBURST`` always INCR.
* ``AxADDR`` is always a multiple of 64. A burst has 1 to 64 beats and never
  crosses a 4 KB boundary.
* At most 64 read bursts (AR accepted, last R not yet received) and 32 write
  bursts (AW accepted, B not yet received) are outstanding at any time.
* ``dma_axi_rready`` and ``dma_axi_bready`` are held high whenever the engine
  is out of reset and initialized, because every client reserves room for
  its data before it issues a read.
* Write data follows AW order. The beats of one burst are consecutive on W,
  with ``wlast`` on the last, and never precede their AW handshake.
  Unaligned heads and tails are written with byte strobes, and a beat may
  have any strobe pattern, including all zeros.

The engine expects your memory system to return read data in order per ID,
and to make a write visible to every later read, of any ID, once its B
response has been given. Responses with ``RRESP`` or ``BRESP`` of SLVERR or
DECERR are errors, handled as described in `Error state`_.

Doorbell slave
--------------

Software writes doorbells to a 16 MB window. Each 64-byte beat is one
record. The beat's address selects the kind of doorbell and the QP (or the
completion queue):

.. list-table:: Doorbell address
   :header-rows: 1
   :widths: 20 80

   * - Bits
     - Meaning
   * - 23:22
     - Kind: 0 ``DB_SQ``, 1 ``DB_SQ_INLINE``, 2 ``DB_RQ``, 3 ``DB_CQ``
   * - 21:6
     - QPN. For ``DB_CQ``, bits 13:6 are the CQN and bits 21:14 are ignored.
   * - 5:0
     - Ignored (write 0)

A burst of ``len + 1`` beats carries consecutive records. Beat ``k`` is
decoded with the address ``AWADDR + 64k``, so one burst can ring
consecutive QPs of one kind. ``AWSIZE`` must be 6, and an INCR burst must
not cross 4 KB. A FIXED burst is taken too. Each of its beats is decoded
with ``AWADDR`` itself, so it rings one QP ``len + 1`` times. ``wstrb`` is ignored and every beat is taken as a
full record.

.. list-table:: Doorbell records
   :header-rows: 1
   :widths: 20 80

   * - Kind
     - Record
   * - ``DB_SQ``
     - Bytes 0 and 1: the new send-queue producer index, little endian. The
       rest is ignored.
   * - ``DB_SQ_INLINE``
     - The whole record is a send WQE (`Send WQE`_). The producer index
       becomes the WQE's ``index`` plus 1. You must also write the same WQE
       into the send queue in host memory, because a retransmission reads
       it from there.
   * - ``DB_RQ``
     - Bytes 0 and 1: the new receive-queue producer index.
   * - ``DB_CQ``
     - Bytes 0 and 1: the new consumer index. Byte 2 bit 0: arm.

A producer or consumer index is taken only when it is after the value the
engine holds, modulo 2^16 (the new value minus the held value is in 1 to
2^15 - 1). An index equal to the held value changes nothing, and an older
index is ignored. This is why a ring may hold at most 2^15 entries.

The slave applies backpressure and never loses a record. ``db_axi_wready``
is low while the destination of the current record cannot take it. One B
response with OKAY is returned per burst, after its last record has been
handed on. Reads of the window are accepted and return ``len + 1`` beats of
zeros with OKAY and ``rlast`` on the last.

Register slave
--------------

The register slave is AXI4-Lite with 32-bit data in a 64 KB window. Address
bits 1:0 are ignored. Every access gets OKAY. A read of an unused address
returns 0 and a write to one is ignored. A write with ``wstrb`` other than
``0xF`` is ignored. AW and W may arrive in either order or together. A read
issued after the B response of a write sees that write. The register map is
in `Register map`_.

Reset and initialization
========================

``rst_n`` is asserted asynchronously and released through a two-flop
synchronizer inside the engine. After release, the engine fills its free
lists and clears its tag arrays in an initialization sweep of about 1,024
cycles. The sweep ends when STATUS.INIT_DONE becomes 1.

You can check this rule: every ready output (``rx_axis_tready``,
``dma_axi_rready``, ``dma_axi_bready``, ``db_axi_awready``,
``db_axi_wready``, ``db_axi_arready``, ``reg_axil_awready``,
``reg_axil_wready`` and ``reg_axil_arready``) is low while ``rst_n`` is low
and stays low until INIT_DONE is 1, and every valid output is low over the
same time. No transfer is accepted on any port before then. INIT_DONE is 1
no later than 1,280 cycles after ``rst_n`` rises. Because the register slave
is held too, the first register read that completes after a reset returns
STATUS.INIT_DONE as 1. An access presented in the first cycle after
``rst_n`` rises waits until INIT_DONE is 1 and is then accepted normally. ``rx_axis_tready`` also stays low
until CONTROL.ENABLE is set.

The engine has one clock and one reset, so a reset always resets the whole
engine. A reset discards:

* every frame being received or sent, every doorbell and register access in
  progress, and every DMA transfer in flight,
* the whole context cache, without write-back, so the lines in host memory
  keep whatever was last written back,
* every pool, timer, coalescing state, outstanding request and READ response
  entry,
* the region, completion-queue and MSI tables, which return to all zeros.

Registers and counters return to their reset values. After a reset you must
reinitialize every QP you use by writing its whole context line in host
memory (`Context line`_), and rewrite the tables.

When you reset the engine alone, in the middle of traffic, reset the models
that talk to it as well, or make them discard what the engine had in
progress. AXI has no rule for a master that disappears, so the engine does
not absorb responses to requests it issued before the reset. The receive
MAC may keep the rest of a frame it had started. The engine then parses
that remainder as a new frame and drops it with the reason its bytes give.
A frame cut on transmit by a reset must be discarded by the MAC model.

Wire format
===========

A frame is an Ethernet II header, an optional 802.1Q tag, an IPv4 or IPv6
header, a UDP header, the Geldrop transport header, the payload and a CRC-32
trailer. Every header ends within the first 128 bytes of the frame.

.. list-table:: Header offsets in the frame
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Header
     - IPv4
     - IPv4, VLAN
     - IPv6
     - IPv6, VLAN
   * - Ethernet (and tag)
     - 0
     - 0
     - 0
     - 0
   * - IP
     - 14
     - 18
     - 14
     - 18
   * - UDP
     - 34
     - 38
     - 54
     - 58
   * - Transport header
     - 42
     - 46
     - 62
     - 66

Ethernet, IP and UDP
--------------------

The Ethernet header is the destination MAC (bytes 0 to 5), the source MAC
(6 to 11) and the EtherType (12 and 13). With a tag, bytes 12 and 13 are
0x8100, bytes 14 and 15 the tag control (PCP in bits 15:13, DEI in bit 12,
VID in bits 11:0) and bytes 16 and 17 the EtherType. The EtherType is 0x0800
for IPv4 and 0x86DD for IPv6. The IPv4, IPv6 and UDP headers have their
standard layouts.

.. list-table:: Header fields on transmit
   :header-rows: 1
   :widths: 35 65

   * - Field
     - Value sent
   * - Destination MAC
     - The QP's ``remote_mac``
   * - Source MAC
     - MAC_HI and MAC_LO registers
   * - Tag
     - Present when the QP's ``vlan_en`` is 1, tag control from ``vlan_tci``
   * - IPv4 version, IHL
     - 4, 5
   * - IPv4 DSCP, ECN
     - The QP's ``dscp`` bits 5:0, ECT(0) (binary 10)
   * - IPv4 total length
     - 20 plus the UDP length
   * - IPv4 identification
     - 0
   * - IPv4 flags, fragment offset
     - DF set, MF clear, reserved clear, offset 0
   * - IPv4 TTL
     - The QP's ``hop_limit``
   * - IPv4 protocol
     - 17
   * - IPv4 header checksum
     - Computed
   * - IPv4 source, destination
     - IPV4 register, the QP's ``remote_ip`` bits 31:0
   * - IPv6 traffic class
     - The QP's ``dscp`` bits 5:0, then ECT(0)
   * - IPv6 flow label
     - 0
   * - IPv6 payload length
     - The UDP length
   * - IPv6 next header, hop limit
     - 17, the QP's ``hop_limit``
   * - IPv6 source, destination
     - IPV6_3 to IPV6_0 registers, the QP's ``remote_ip``
   * - UDP source port
     - The QP's ``udp_src_port``
   * - UDP destination port
     - UDP_PORT register
   * - UDP length
     - 8 plus the transport header, payload and trailer
   * - UDP checksum
     - 0

The IP version follows the QP's ``ipv6`` bit. ACKs, NAKs, CNPs, READ
responses and atomic responses are sent to the QP's peer with the same
fields as its requests.

On receive the engine checks the destination MAC, the IP version, the
destination IP address, the IPv4 header checksum, IHL, protocol and fragment
fields, the IPv6 next header, the UDP destination port and the lengths, as
listed in `Receive drops`_. It ignores the source MAC, the tag's content, the
source IP address, DSCP, TTL or hop limit, the IPv4 identification and DF
flag, the IPv6 flow label, the UDP source port and the UDP checksum. A packet
is matched to its QP by the destination QPN alone. The sender's address is
not compared with the QP's peer.

The ECN field is honored. A request packet received with ECN 11 (CE) makes
its QP send a CNP (`Congestion notification`_). CE on responses, ACKs and
CNPs is ignored.

Transport header
----------------

The transport header is a 16-byte base header followed by the extension of
its opcode. Offsets in the tables below count from the first byte of the
transport header.

.. list-table:: Base header
   :header-rows: 1
   :widths: 14 22 64

   * - Bytes
     - Field
     - Meaning
   * - 0
     - ``opcode``
     - Opcode (table below)
   * - 1 bit 7
     - ``ack_req``
     - Acknowledge request
   * - 1 bit 6
     - ``solicited``
     - Solicited event
   * - 1 bits 5:4
     - reserved
     - Sent as 0, ignored
   * - 1 bits 3:0
     - ``version``
     - Transport version, 1
   * - 2, 3
     - ``hdr_csum``
     - Header checksum
   * - 4
     - reserved
     - Sent as 0, ignored
   * - 5 to 7
     - ``dst_qpn``
     - Destination QPN, 24 bits. Values above 65,535 are dropped.
   * - 8
     - reserved
     - Sent as 0, ignored
   * - 9 to 11
     - ``psn``
     - PSN
   * - 12
     - reserved
     - Sent as 0, ignored
   * - 13 to 15
     - ``oldest_psn``
     - The sender's oldest unacknowledged PSN, in requests

.. list-table:: Opcodes
   :header-rows: 1
   :widths: 10 26 12 12 14 26

   * - Code
     - Name
     - Extension bytes
     - Payload
     - Immediate
     - Carried in
   * - 0x00
     - ``OP_SEND_FIRST``
     - 8
     - yes
     - no
     - request
   * - 0x01
     - ``OP_SEND_MIDDLE``
     - 8
     - yes
     - no
     - request
   * - 0x02
     - ``OP_SEND_LAST``
     - 8
     - yes
     - no
     - request
   * - 0x03
     - ``OP_SEND_LAST_IMM``
     - 12
     - yes
     - yes
     - request
   * - 0x04
     - ``OP_SEND_ONLY``
     - 8
     - yes
     - no
     - request
   * - 0x05
     - ``OP_SEND_ONLY_IMM``
     - 12
     - yes
     - yes
     - request
   * - 0x06
     - ``OP_WRITE_FIRST``
     - 16
     - yes
     - no
     - request
   * - 0x07
     - ``OP_WRITE_MIDDLE``
     - 16
     - yes
     - no
     - request
   * - 0x08
     - ``OP_WRITE_LAST``
     - 16
     - yes
     - no
     - request
   * - 0x09
     - ``OP_WRITE_LAST_IMM``
     - 20
     - yes
     - yes
     - request
   * - 0x0A
     - ``OP_WRITE_ONLY``
     - 16
     - yes
     - no
     - request
   * - 0x0B
     - ``OP_WRITE_ONLY_IMM``
     - 20
     - yes
     - yes
     - request
   * - 0x0C
     - ``OP_READ_REQ``
     - 24
     - no
     - no
     - request
   * - 0x0D
     - ``OP_READ_RESP``
     - 8
     - yes
     - no
     - response
   * - 0x0E
     - ``OP_CMP_SWAP``
     - 32
     - no
     - no
     - request
   * - 0x0F
     - ``OP_FETCH_ADD``
     - 32
     - no
     - no
     - request
   * - 0x10
     - ``OP_ATOMIC_RESP``
     - 12
     - no
     - no
     - response
   * - 0x11
     - ``OP_ACK``
     - 24
     - no
     - no
     - response
   * - 0x12
     - ``OP_CNP``
     - 0
     - no
     - no
     - response

Opcodes 0x13 to 0xFF are invalid. A packet of an opcode without payload
carries none. Requests travel from the requester to the responder, and
responses, ACKs and CNPs travel back.

Extensions
----------

.. list-table:: WRITE extension (16 bytes, 20 with immediate)
   :header-rows: 1
   :widths: 14 16 70

   * - Bytes
     - Field
     - Meaning
   * - 16 to 23
     - ``raddr``
     - Remote virtual address of this packet's first payload byte
   * - 24 to 27
     - ``rkey``
     - Remote key of the target region
   * - 28 to 31
     - ``msg_len``
     - Length of the whole message in bytes, the same in every packet
   * - 32 to 35
     - ``imm``
     - Immediate data, in ``OP_WRITE_LAST_IMM`` and ``OP_WRITE_ONLY_IMM``
       only

.. list-table:: SEND extension (8 bytes, 12 with immediate)
   :header-rows: 1
   :widths: 14 16 70

   * - Bytes
     - Field
     - Meaning
   * - 16 to 19
     - ``ssn``
     - Send sequence number of the message, the same in every packet
   * - 20 to 23
     - ``offset``
     - Byte offset of this packet's payload in the message
   * - 24 to 27
     - ``imm``
     - Immediate data, in ``OP_SEND_LAST_IMM`` and ``OP_SEND_ONLY_IMM``
       only

.. list-table:: READ request extension (24 bytes)
   :header-rows: 1
   :widths: 14 16 70

   * - Bytes
     - Field
     - Meaning
   * - 16 to 23
     - ``raddr``
     - Remote virtual address of the first byte to read
   * - 24 to 27
     - ``rkey``
     - Remote key
   * - 28 to 31
     - ``len``
     - Bytes to read, 1 to 256 times the MTU
   * - 32 to 35
     - ``tag``
     - Requester tag, returned in every response. Its value is chosen by
       the requester and is opaque to the responder.
   * - 36 to 39
     - ``offset``
     - Byte offset of ``raddr`` within the original request. It is 0 in a
       first request and names the start of the missing range in a
       re-request (`READ`_).

.. list-table:: READ response extension (8 bytes)
   :header-rows: 1
   :widths: 14 16 70

   * - Bytes
     - Field
     - Meaning
   * - 16 to 19
     - ``tag``
     - The request's tag
   * - 20 to 23
     - ``offset``
     - Byte offset of this response's payload within the original request

.. list-table:: Atomic request extension (32 bytes)
   :header-rows: 1
   :widths: 14 16 70

   * - Bytes
     - Field
     - Meaning
   * - 16 to 23
     - ``raddr``
     - Remote virtual address, a multiple of 8
   * - 24 to 27
     - ``rkey``
     - Remote key
   * - 28 to 31
     - ``tag``
     - Requester tag, returned in the response
   * - 32 to 39
     - ``swap_add``
     - Swap value (compare-and-swap) or addend (fetch-and-add)
   * - 40 to 47
     - ``compare``
     - Compare value (compare-and-swap), ignored by fetch-and-add

.. list-table:: Atomic response extension (12 bytes)
   :header-rows: 1
   :widths: 14 16 70

   * - Bytes
     - Field
     - Meaning
   * - 16 to 19
     - ``tag``
     - The request's tag
   * - 20 to 27
     - ``orig``
     - The 8-byte value at ``raddr`` before the operation

.. list-table:: ACK extension (24 bytes)
   :header-rows: 1
   :widths: 14 16 70

   * - Bytes
     - Field
     - Meaning
   * - 16
     - ``syndrome``
     - 0x00 ACK, 0x01 sequence NAK, 0x02 receiver-not-ready NAK, 0x03 access
       NAK, 0x04 invalid-request NAK, 0x05 selective NAK
   * - 17 to 19
     - ``cum_psn``
     - Cumulative PSN: every PSN up to and including it has been received
   * - 20
     - ``sack_count``
     - Number of valid SACK ranges, 0 to 4
   * - 21 to 23
     - ``nak_psn``
     - The PSN a NAK names. In an ACK it is ``cum_psn`` + 1.
   * - 24 to 27
     - SACK range 1
     - Byte 24: length minus 1. Bytes 25 to 27: first PSN.
   * - 28 to 31
     - SACK range 2
     - As range 1
   * - 32 to 35
     - SACK range 3
     - As range 1
   * - 36 to 39
     - SACK range 4
     - As range 1

A SACK range covers the PSNs from its first PSN to first PSN plus length
minus 1. Ranges are sent in increasing PSN order starting at range 1, and
ranges past ``sack_count`` are sent as zeros. In ``gdr_ext_ack_t``, range 1
is ``sack[3]``.

The base header of a response is filled in this way. ``ack_req`` and
``solicited`` are 0 in every response, ACK and CNP. ``psn`` is the request's
PSN in a READ or atomic response, and the responder's ``epsn`` - 1 in an ACK
or CNP. ``oldest_psn`` is 0 in all of them. The receiver ignores ``psn`` in
ACKs and CNPs and ``oldest_psn`` in everything but requests.

Header checksum and CRC trailer
-------------------------------

``hdr_csum`` protects the transport header, so the receiver can trust its
addresses and keys before the CRC is known. It is the ones' complement of the
16-bit ones'-complement sum of the whole transport header (base header and
extension, taken as big-endian 16-bit words) computed with ``hdr_csum`` set
to zero, exactly as the IPv4 header checksum. A received header is good when
the ones'-complement sum of all its words, ``hdr_csum`` included, is 0xFFFF.
Every extension length is even, so the header is a whole number of words.

The CRC-32 trailer is the 4 bytes after the payload. It is zlib's
``crc32`` (reflected polynomial 0xEDB88320, initial value and final XOR
0xFFFFFFFF) over the transport header and the payload, and it is sent least
significant byte first. The trailer is not part of its own CRC.

Lengths
-------

With ``L2`` the Ethernet header length (14, or 18 with a tag), ``E`` the
extension length of the opcode and ``P`` the payload length:

* UDP length = 8 + 16 + ``E`` + ``P`` + 4.
* IPv4 total length = 20 + UDP length, and IPv6 payload length = UDP length.
* Frame length = ``L2`` + IPv4 total length, or ``L2`` + 40 + IPv6 payload
  length, exactly. Frames are never padded. The shortest valid frame (a CNP
  over IPv4) has 62 bytes and the longest (a 4 KB payload over IPv6 with a
  tag and a 20-byte extension) 4,202 bytes.
* ``P`` is 0 to 4,096, and 0 for an opcode without payload.

The receiver computes ``P`` from the UDP length.

Messages and packets
--------------------

A message is the work of one WQE. A WRITE or SEND message of ``L`` bytes on
a QP whose MTU is ``M`` (1,024, 2,048 or 4,096 bytes) is sent as
``n = max(1, ceil(L / M))`` packets with consecutive PSNs. Every packet but
the last carries exactly ``M`` bytes, and the last carries the rest
(``L - (n - 1) M`` bytes, or 0 for an empty message).

.. list-table:: Opcode sequence of a message
   :header-rows: 1
   :widths: 30 70

   * - Packets
     - Opcodes
   * - 1
     - ``ONLY`` or ``ONLY_IMM``
   * - 2 or more
     - ``FIRST``, then ``MIDDLE`` for each packet but the first and the last,
       then ``LAST`` or ``LAST_IMM``

The ``_IMM`` opcodes are used for WRITE with immediate and SEND with
immediate. ``ack_req`` is set on the last packet of every message and clear
on the others. A READ request and an atomic are one-packet messages, so they
carry ``ack_req`` too. ``solicited`` is copied from the WQE on the last
packet of a SEND or WRITE with immediate and is 0 elsewhere.

In packet ``i`` of a message (counting from 0), a WRITE carries ``raddr`` =
WQE ``raddr`` + ``i M`` and a SEND carries ``offset`` = ``i M``. A READ of up
to 256 ``M`` bytes is one request. A longer READ is sent as several
requests, one PSN each, request ``j`` reading from WQE ``raddr`` + ``j 256
M``. The responder answers a READ request of ``len`` bytes with ``max(1,
ceil(len / M))`` READ responses of ``M`` bytes each except the last, in
increasing offset order. An atomic takes one PSN and is answered by one
atomic response.

Both QPs of a connection must use the same MTU. The responder checks the
payload length of each request packet against its own MTU (`Sequence
tracking at the responder`_).

Each request carries in ``oldest_psn`` the requester's oldest unacknowledged
PSN at the time the packet is sent, retransmissions included. The oldest
unacknowledged PSN is the earlier of the cumulative acknowledged PSN plus 1
and the PSN of the QP's oldest READ or atomic whose response is incomplete.
The requester sends a packet only when its PSN minus the oldest
unacknowledged PSN is below 256.

The requester moves its recorded oldest unacknowledged PSN forward in
steps. Each received ACK, NAK or response, retransmission, confirm and timer
operation of the QP advances it by up to four PSNs and stops it at the first
message start it crosses, which completes the WQE before that start. The
``oldest_psn`` carried in a request can therefore trail the true value by a
few operations. It is never after the true value.
Because the window check uses the recorded value too, the window closes a
little early. The QP keeps taking these steps on its own until the recorded
value reaches the next PSN, so no further traffic is needed for its
completions.

Receive drops
=============

The engine checks every received frame in the order of the table below and
drops a frame at the first condition that holds. The frame is counted once,
in the counter of that reason, and the reason is decided over the whole
frame. A frame with a MAC error, for example, is counted as ``DROP_MAC_ERR``
whatever else is wrong with it. ``F`` is the frame length in bytes and
``L2`` the Ethernet header length (18 when bytes 12 and 13 are 0x8100,
otherwise 14).

.. list-table:: Drop reasons, in order of precedence
   :header-rows: 1
   :widths: 5 20 55 20

   * - Code
     - Reason
     - Condition
     - Counter
   * - 0
     - ``DROP_MAC_ERR``
     - ``rx_axis_tuser`` is 1 on the last beat
     - RX_DROP_MAC_ERR
   * - 1
     - ``DROP_RUNT``
     - The frame ends inside its headers or before its IP length. ``F``
       is less than ``L2``, or the EtherType is IPv4 and ``F`` is less than
       ``L2`` + 44 (through the base transport header), or the EtherType is
       IPv6 and ``F`` is less than ``L2`` + 64, or ``F`` is less than ``L2``
       plus the IP length (IPv4 total length, or 40 + IPv6 payload length)
     - RX_DROP_RUNT
   * - 2
     - ``DROP_ETHERTYPE``
     - The EtherType (after at most one tag) is neither 0x0800 nor 0x86DD
     - RX_DROP_ETHERTYPE
   * - 3
     - ``DROP_DST_MAC``
     - The destination MAC differs from MAC_HI and MAC_LO. Broadcast and
       multicast addresses are not accepted.
     - RX_DROP_DST_MAC
   * - 4
     - ``DROP_DST_IP``
     - The destination address differs from IPV4 (IPv4) or IPV6_0 to IPV6_3
       (IPv6)
     - RX_DROP_DST_IP
   * - 5
     - ``DROP_IPV4_HDR``
     - IPv4 with version other than 4, IHL other than 5 or protocol other
       than 17
     - RX_DROP_IPV4_HDR
   * - 6
     - ``DROP_IPV4_CSUM``
     - IPv4 header checksum wrong
     - RX_DROP_IPV4_CSUM
   * - 7
     - ``DROP_IPV4_FRAG``
     - IPv4 with MF set or fragment offset other than 0
     - RX_DROP_IPV4_FRAG
   * - 8
     - ``DROP_IPV6_NEXT``
     - IPv6 with version other than 6 or next header other than 17
     - RX_DROP_IPV6_NEXT
   * - 9
     - ``DROP_UDP_PORT``
     - UDP destination port differs from UDP_PORT
     - RX_DROP_UDP_PORT
   * - 10
     - ``DROP_LENGTH``
     - ``F`` is greater than ``L2`` plus the IP length, or the UDP length
       differs from the IP payload length (IPv4 total length minus 20, or
       the IPv6 payload length), or the UDP length is less than 8 + 16 +
       ``E`` + 4, or the payload length is above 4,096, or the payload length
       is not 0 for an opcode without payload. ``E`` is the extension length
       of the opcode, taken as 0 for an invalid opcode. An invalid opcode
       counts as one without payload.
     - RX_DROP_LENGTH
   * - 11
     - ``DROP_VERSION``
     - Transport version other than 1
     - RX_DROP_VERSION
   * - 12
     - ``DROP_OPCODE``
     - Opcode above 0x12
     - RX_DROP_OPCODE
   * - 13
     - ``DROP_HDR_CSUM``
     - Transport header checksum bad
     - RX_DROP_HDR_CSUM
   * - 14
     - ``DROP_CRC``
     - CRC-32 trailer wrong
     - RX_DROP_CRC
   * - 15
     - ``DROP_QPN_RANGE``
     - ``dst_qpn`` above 65,535
     - RX_DROP_QPN_RANGE
   * - 16
     - ``DROP_BUF_FULL``
     - When the headers have been checked, the receive buffer has fewer free
       64-byte cells than the packet needs
     - RX_DROP_BUF_FULL

Every frame on the receive stream is counted exactly once, either in
RX_PACKETS (no reason applies) or in one drop counter, so the number of
frames you sent equals RX_PACKETS plus the sum of the seventeen drop
counters. A packet needs ``ceil((s + P) / 64)`` cells, at least 1, where
``s`` is the frame offset of its first payload byte modulo 64.
``DROP_BUF_FULL`` depends on the buffer's state and cannot be predicted by
a model, but it never happens when the engine drains its buffer (transmit
ready, host memory answering within 400 cycles, and no received packet
waiting for a cache set whose four ways are held by busy QPs).

A packet with a bad CRC or a MAC error may already have had part of its
payload written to host memory (`Placement`_). Nothing else of it takes
effect beyond the HEAD decisions of `Sequence tracking at the responder`_.

A frame dropped as ``DROP_RUNT`` because it ends before its IP length, or as
``DROP_LENGTH`` because it runs past it, is found only at its last beat. If
its IP length makes it a packet of four beats or more, it passed every
header check and it ended after its second beat, its HEAD has already been
handled. It is then treated like a packet with a bad CRC: its HEAD
decisions stand, part of its payload may be in memory, and it is never
committed. Any other such frame has no effect beyond its drop counter. Later stages drop packets for reasons of their own (QP state, window,
resources), which are counted separately and listed in `Sequence tracking at
the responder`_ and `Register map`_.

Host memory formats
===================

Every structure in host memory is little endian. Where a field holds a
network address, the value's most significant byte is the first byte on the
wire, so it is stored last. The MAC address ``02:00:00:00:00:01``, for
example, is stored in ``remote_mac`` as the bytes ``01 00 00 00 00 02``.
Reserved bytes must be written as 0 and are ignored.

Context line
------------

The context of QP ``n`` is a 512-byte line at ``QPC_BASE + n * 512``. It has
four parts. CFG (bytes 0 to 63) is the configuration, which only you write.
RSP (bytes 64 to 127) is the responder state, REQ (bytes 128 to 255) the
requester state and REC (bytes 256 to 319) the atomic replay records, all
three written by the engine when it writes the line back. Bytes 320 to 511
are reserved, and the engine neither reads nor writes them. A fill reads
bytes 0 to 319 in one burst of five beats, and a write-back writes bytes 64
to 319 in one burst of four beats.

.. list-table:: CFG, line bytes 0 to 63
   :header-rows: 1
   :widths: 14 20 66

   * - Bytes
     - Field
     - Meaning
   * - 0
     - ``state``
     - 0 RESET, 1 READY, 2 ERROR (`Queue pair states and commands`_)
   * - 1 bit 0
     - ``ipv6``
     - Send over IPv6 (1) or IPv4 (0)
   * - 1 bit 1
     - ``vlan_en``
     - Send with an 802.1Q tag
   * - 1 bit 2
     - ``remote_write``
     - The peer may WRITE to this QP
   * - 1 bit 3
     - ``remote_read``
     - The peer may READ through this QP
   * - 1 bit 4
     - ``remote_atomic``
     - The peer may send atomics to this QP
   * - 2
     - ``mtu``
     - 0 for 1,024 bytes, 1 for 2,048, 2 for 4,096. Other values act as 2.
   * - 3
     - ``retry_limit``
     - Timeouts tolerated before the QP moves to error
   * - 4, 5
     - ``timeout_ticks``
     - Retransmission timeout in ticks, 1 or more
   * - 6, 7
     - ``vlan_tci``
     - Tag control sent with ``vlan_en``
   * - 8 to 11
     - ``remote_qpn``
     - The peer's QPN, sent as ``dst_qpn``. Bits 31:24 are ignored.
   * - 12, 13
     - ``udp_src_port``
     - UDP source port
   * - 14, 15
     - ``pd``
     - Protection domain
   * - 16
     - ``sq_cqn``
     - Completion queue of the send queue
   * - 17
     - ``rq_cqn``
     - Completion queue of the receive queue
   * - 18
     - ``sq_log_size``
     - The send queue holds ``2^sq_log_size`` WQEs, 0 to 15
   * - 19
     - ``rq_log_size``
     - The receive queue holds ``2^rq_log_size`` WQEs, 0 to 15
   * - 20
     - ``dscp``
     - DSCP sent, bits 5:0
   * - 21
     - ``hop_limit``
     - IPv4 TTL or IPv6 hop limit sent
   * - 22
     - ``rnr_retry_limit``
     - Receiver-not-ready NAKs tolerated before the QP moves to error
       (`Receiver-not-ready wait`_)
   * - 24 to 29
     - ``remote_mac``
     - The peer's MAC address
   * - 30, 31
     - ``rnr_delay``
     - Wait after a receiver-not-ready NAK, in ticks
   * - 32 to 47
     - ``remote_ip``
     - The peer's IPv6 address, or its IPv4 address in bytes 32 to 35 with
       bytes 36 to 47 zero
   * - 48 to 55
     - ``sq_base``
     - Send queue address, a multiple of 64
   * - 56 to 63
     - ``rq_base``
     - Receive queue address, a multiple of 64

.. list-table:: RSP, line bytes 64 to 127
   :header-rows: 1
   :widths: 14 20 66

   * - Bytes
     - Field
     - Meaning
   * - 64 to 66
     - ``epsn``
     - Expected PSN: every request PSN before it has been received. While
       the QP holds a bitmap, it can stop short of marked PSNs for the few
       cycles until the engine moves it past them.
   * - 68 bit 0
     - ``error``
     - The QP is in error (responder side)
   * - 68 bit 1
     - ``bitmap_valid``
     - The QP holds an out-of-order bitmap
   * - 68 bit 2
     - ``nak_sent``
     - A sequence NAK was sent at the current ``epsn``
   * - 68 bit 3
     - ``ack_pending``
     - A coalesced ACK is owed
   * - 68 bit 4
     - ``head_accepted``
     - The last HEAD was accepted and waits for its TAIL
   * - 68 bit 5
     - ``recv_wait``
     - A SEND was dropped while its receive WQE was being fetched, because
       no lane was free
   * - 69
     - ``bitmap``
     - Handle of the out-of-order bitmap
   * - 70
     - ``ack_count``
     - Packets committed since the last ACK
   * - 72 to 75
     - ``ack_time``
     - Tick of the oldest unacknowledged commit
   * - 76 to 79
     - ``cnp_time``
     - Tick of the last CNP sent
   * - 80 to 83
     - ``expected_ssn``
     - Send sequence number of the next SEND message to complete
   * - 84, 85
     - ``rq_consumer``
     - Next receive WQE to complete
   * - 86, 87
     - ``rq_producer``
     - Receive-queue producer index from the last doorbell
   * - 88, 89
     - ``rq_prefetch``
     - Next receive WQE to fetch
   * - 90
     - ``msg_end_used``
     - Reserved. The engine counts the records of a QP with its bitmap.
   * - 91 bit 7
     - ``park_valid``
     - Packets of the QP wait in a lane for a receive WQE
   * - 91 bits 2:0
     - ``park_lane``
     - The lane, while ``park_valid`` is set
   * - 92 to 94
     - ``rq_handles``
     - Receive WQE buffer entry of slot ``k`` (0 to 3) in bits ``6k + 5``
       to ``6k``, for the WQE whose index modulo 4 is ``k``
   * - 95 bits 3:0
     - ``rq_loaded``
     - Bit ``k`` is set while slot ``k`` holds a fetched receive WQE
   * - 96 to 99
     - ``msn``
     - Receive messages completed
   * - 100 to 111
     - ``rq_end_psn``
     - PSN of the last packet of the SEND that uses slot ``k``, in bytes
       ``100 + 3k`` to ``102 + 3k``, while bit ``k`` of ``rq_end_held`` is
       set
   * - 112 bits 3:0
     - ``rq_end_held``
     - Bit ``k`` is set while the last packet of the SEND that uses slot
       ``k`` has been accepted ahead of ``epsn``

.. list-table:: REQ, line bytes 128 to 255
   :header-rows: 1
   :widths: 14 20 66

   * - Bytes
     - Field
     - Meaning
   * - 128 to 130
     - ``next_psn``
     - PSN of the next new packet
   * - 132 to 134
     - ``acked_psn``
     - Cumulative acknowledged PSN plus 1
   * - 136 to 138
     - ``oldest_psn``
     - Oldest unacknowledged PSN
   * - 140 to 142
     - ``oldest_start``
     - First PSN of the WQE that holds ``oldest_psn``
   * - 144, 145
     - ``oldest_wqe``
     - Index of that WQE
   * - 146, 147
     - ``sq_producer``
     - Send-queue producer index
   * - 148, 149
     - ``sq_send``
     - Index of the WQE being sent
   * - 150
     - ``rate_seq``
     - Version of the token bucket
   * - 151 bit 0
     - ``rate_cut``
     - A CNP has been received and the rate is not yet cut
   * - 152 to 155
     - ``wqe_offset``
     - Bytes of that WQE already sent
   * - 156 to 158
     - ``cursor``
     - Retransmission cursor
   * - 160 bit 0
     - ``error``
     - The QP is in error (requester side)
   * - 160 bit 1
     - ``retx_active``
     - Retransmissions are owed
   * - 160 bit 2
     - ``bitmap_valid``
     - The QP holds a retransmission bitmap
   * - 160 bit 3
     - ``timer_valid``
     - The QP holds a timer entry
   * - 160 bit 4
     - ``outstanding``
     - Packets are unacknowledged
   * - 160 bit 5
     - ``go_back``
     - The pool-empty go-back was taken at the current acknowledged PSN
   * - 160 bit 6
     - ``sel_valid``
     - ``sel_psn`` is valid
   * - 160 bit 7
     - ``round_valid``
     - ``round_end`` is in use. The first ACK and every recovery round set
       it. While it is clear, as on a zeroed line, ``round_end`` is ignored,
       because 0 can lie inside a window that spans the PSN wrap.
   * - 161
     - ``bitmap``
     - Handle of the retransmission bitmap
   * - 162
     - ``retry_count``
     - Timeouts since the oldest unacknowledged PSN last moved
   * - 163
     - ``rnr_count``
     - Receiver-not-ready NAKs since the acknowledged PSN last moved
   * - 164, 165
     - ``timer``
     - Timer entry handle
   * - 166, 167
     - ``charge``
     - Payload bytes sent since ``refill_time`` and not yet taken from
       ``tokens``
   * - 168 to 171
     - ``deadline``
     - Retransmission deadline, in ticks
   * - 172 to 175
     - ``tokens``
     - Token bucket level, bytes, signed
   * - 176 to 179
     - ``rate``
     - Sending rate in bytes a tick. 0 means not limited.
   * - 180 to 183
     - ``refill_time``
     - Tick of the last token refill
   * - 184 to 186
     - ``round_end``
     - End of the current recovery round. The round runs while ``cursor``
       differs from it.
   * - 188 to 191
     - ``rate_time``
     - Tick of the last CNP or of the last rate increase
   * - 192 to 223
     - ``start_ring``
     - Bit ``i`` is set when a message starts at a PSN whose bits 7:0 are
       ``i``
   * - 224 to 226
     - ``sel_psn``
     - PSN last resent for a selective NAK, while ``sel_valid`` is set
   * - 228 to 230
     - ``sack_end``
     - One past the highest marked PSN, while ``bitmap_valid`` is set
   * - 232 to 235
     - ``atomic_psn``
     - Bits 7:0 of the PSNs of the last four atomics sent, the newest in
       byte 232
   * - 236 bits 3:0
     - ``atomic_valid``
     - Bit ``k`` is set when byte ``232 + k`` holds an atomic
   * - 237 bit 0
     - ``rnr_wait``
     - The QP waits after a receiver-not-ready NAK
   * - 240 to 242
     - ``rnr_psn``
     - PSN to send again when the wait ends, while ``rnr_wait`` is set
   * - 248 to 255
     - ``sel_notes``
     - Bit ``i`` is set when a PSN whose bits 5:0 are ``i``, less than 64
       above ``acked_psn``, has been sent again for a selective NAK in this
       round

.. list-table:: REC, line bytes 256 to 319
   :header-rows: 1
   :widths: 14 20 66

   * - Bytes
     - Field
     - Meaning
   * - 256 + 12k to 263 + 12k
     - ``result``
     - Record ``k`` (0 to 3): the original value the atomic returned
   * - 264 + 12k to 266 + 12k
     - ``psn``
     - Record ``k``: PSN of the atomic
   * - 267 + 12k bit 0
     - ``valid``
     - Record ``k`` holds an atomic
   * - 267 + 12k bit 1
     - ``done``
     - Record ``k`` holds the atomic's result
   * - 304 bits 1:0
     - ``next_record``
     - Reserved. The engine keeps the value you write.

Bytes not listed are reserved. Before the first use of a QP, and after every
reset of the engine, you write the whole line:

* CFG as you need it, with ``state`` 1 (READY).
* RSP all zero except ``epsn``, which is the first PSN the peer will send.
* REC all zero.
* REQ all zero except ``next_psn``, ``acked_psn``, ``oldest_psn`` and
  ``oldest_start``, which all hold the first PSN this QP will send.

The first PSN in each direction may be any 24-bit value. With REQ zeroed
this way, the first send WQE is index 0 at ring slot 0, the first receive
WQE is index 0, the first SEND message has ``ssn`` 0, and the QP is not
rate limited. The engine reads the line when the QP is first used or loaded
(`Queue pair states and commands`_). You must not write a line while it may
be cached, except its CFG part before a MODIFY command and the whole line
of a QP in RESET before the MODIFY that moves it out of RESET.

Send WQE
--------

The send queue is a ring of ``2^sq_log_size`` entries of 64 bytes at
``sq_base``. WQE index ``i`` (16 bits) is at slot ``i mod 2^sq_log_size``.

.. list-table:: Send WQE, 64 bytes
   :header-rows: 1
   :widths: 14 20 66

   * - Bytes
     - Field
     - Meaning
   * - 0
     - ``opcode``
     - 0 WRITE, 1 WRITE with immediate, 2 SEND, 3 SEND with immediate,
       4 READ, 5 compare-and-swap, 6 fetch-and-add
   * - 1 bit 0
     - ``inline_data``
     - The payload is in bytes 32 to 63 (WRITE and SEND only)
   * - 1 bit 1
     - ``signaled``
     - Ignored. Every WQE completes with an entry.
   * - 1 bit 2
     - ``fence``
     - Start this WQE only when nothing earlier is outstanding
   * - 1 bit 3
     - ``solicited``
     - Set ``solicited`` on the message's last packet (SEND and WRITE with
       immediate)
   * - 2, 3
     - ``index``
     - This WQE's index
   * - 4 to 7
     - ``len``
     - Message length in bytes. Ignored for atomics, which are always 8
       bytes. At most 32 with ``inline_data``. At least 1 for a READ.
   * - 8 to 15
     - ``laddr``
     - Local address: source of a WRITE or SEND, target of a READ or of an
       atomic's original value (a multiple of 8)
   * - 16 to 23
     - ``raddr``
     - Remote address of a WRITE, READ or atomic
   * - 24 to 27
     - ``rkey``
     - Remote key of a WRITE, READ or atomic
   * - 28 to 31
     - ``lkey``
     - Local key of ``laddr``
   * - 32 to 35
     - ``imm``
     - Immediate data
   * - 36 to 39
     - ``ssn``
     - Send sequence number of a SEND: the number of SEND WQEs posted on
       this QP before it, modulo 2^32. You write it.
   * - 48 to 55
     - ``compare``
     - Compare value of a compare-and-swap
   * - 56 to 63
     - ``swap_add``
     - Swap value or addend

With ``inline_data`` set on a WRITE or SEND, bytes 32 to 63 hold up to 32
bytes of payload, and ``laddr`` and ``lkey`` are ignored. The flag is
ignored on other opcodes, whose fields overlap those bytes. With
``inline_data`` on a WRITE with immediate, ``imm`` is payload bytes 0 to 3.

Receive WQE
-----------

The receive queue is a ring of ``2^rq_log_size`` entries of 64 bytes at
``rq_base``, indexed like the send queue.

.. list-table:: Receive WQE, 64 bytes
   :header-rows: 1
   :widths: 14 20 66

   * - Bytes
     - Field
     - Meaning
   * - 0 to 7
     - ``addr``
     - Buffer address
   * - 8 to 11
     - ``len``
     - Buffer length in bytes
   * - 12 to 15
     - ``lkey``
     - Local key of the buffer
   * - 16, 17
     - ``index``
     - This WQE's index

Completion entry
----------------

A completion queue (CQ) is a ring of ``2^log_size`` entries of 64 bytes at
the base given in its CQ table entry (`Indirect tables`_).

.. list-table:: Completion entry, 64 bytes
   :header-rows: 1
   :widths: 14 20 66

   * - Bytes
     - Field
     - Meaning
   * - 0
     - ``opcode``
     - The WQE opcode, or 0xFF where the engine does not record it
       (`Completions`_)
   * - 1
     - ``status``
     - 0 OK, 1 flushed, 2 local access error, 3 remote access error,
       4 retry limit exceeded, 5 remote invalid request, 6 DMA error,
       7 RNR retry limit exceeded
   * - 2 bit 0
     - ``imm_valid``
     - ``imm`` holds immediate data
   * - 2 bit 1
     - ``recv``
     - Responder completion (receive queue)
   * - 3 bit 0
     - ``phase``
     - Phase bit
   * - 4 to 7
     - ``qpn``
     - Local QPN
   * - 8, 9
     - ``wqe_index``
     - Index of the WQE completed
   * - 12 to 15
     - ``byte_len``
     - Bytes received, in responder entries
   * - 16 to 19
     - ``imm``
     - Immediate data

The engine writes entry number ``p`` (counting every entry the CQ has taken
since its table entry was written, modulo 2^16) to slot ``p mod 2^log_size``
with ``phase`` = 1 when ``floor(p / 2^log_size)`` is even and 0 when it is
odd. You clear the ring to zeros before use, so an entry is new when its
``phase`` matches the pass you expect, starting with 1. Every entry is one
64-byte write of a full beat.

Region table entry
------------------

The region table has 1,024 entries on chip, written through registers
(`Indirect tables`_). A key (``rkey`` or ``lkey``) selects entry
``key[9:0]``, and its bits 31:10 must equal the entry's key tag.

.. list-table:: Region table entry
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Meaning
   * - ``valid``
     - The entry is in use
   * - ``local_write``
     - The engine may write the region for this host (SEND placement, READ
       and atomic results)
   * - ``remote_write``, ``remote_read``, ``remote_atomic``
     - Rights the peer may use through ``rkey``
   * - ``page_2m``
     - Pages are 2 MB (1) or 4 KB (0)
   * - ``pd``
     - Protection domain. It must equal the QP's ``pd``.
   * - ``key_tag``
     - Key bits 31:10
   * - ``base``
     - First virtual address of the region
   * - ``length``
     - Length in bytes
   * - ``pt_base``
     - Address of the region's page table, a multiple of 8

An access of ``len`` bytes at virtual address ``va`` is allowed when the entry
is valid, the key tag matches, ``pd`` matches, ``[va, va + len)`` lies inside
``[base, base + length)`` and the right it needs is set. Reading local data
for transmit needs no right.

Page table
----------

A region's page table is a flat array of 8-byte entries at ``pt_base``. The
entry for virtual address ``va`` is number ``(va - (base rounded down to the
page size)) >> s``, where ``s`` is 12 for 4 KB pages and 21 for 2 MB pages.

.. list-table:: Page-table entry, 8 bytes
   :header-rows: 1
   :widths: 20 80

   * - Bits
     - Meaning
   * - 0
     - Valid
   * - 11:1
     - Reserved
   * - 63:12
     - Physical address bits 63:12 of the page. For a 2 MB page bits 20:12
       are ignored.

The physical address of ``va`` is the page's address plus ``va`` modulo the
page size. An entry that is not valid fails the access. The engine caches
translations in a 512-entry translation cache, reads the page table in
aligned 64-byte blocks and keeps the last four for later lookups, reads the
next block of a region ahead of use, and writes no page-table entry. If you
change a page table, rewrite its region entry afterwards, which flushes the
cached translations and blocks.

MSI vector entry
----------------

The MSI vector table has 256 entries, written through registers
(`Indirect tables`_). An entry holds a 64-bit address, a 32-bit data value
and a mask bit. Raising a vector writes the data value, 4 bytes little
endian, to the address (bits 1:0 taken as 0), as one AXI write beat with
four strobes set. A masked vector records the event in its pending bit
instead, and unmasking a vector with the pending bit set writes the MSI once
and clears the bit.

Operations
==========

Posting work
------------

To send, you write WQEs into the send queue and ring a ``DB_SQ`` doorbell
with the producer index one past the last WQE, or a ``DB_SQ_INLINE``
doorbell that carries the last WQE itself. The engine fetches the WQEs it
does not hold, several in one burst, and sends them in index order, one
message after another. A WQE may start only when the QP is READY, not in
error, its window is open, its rate limit allows it and, for a WQE with
``fence``, when the oldest unacknowledged PSN equals the next PSN. You must
not post more WQEs than the ring holds. A WQE slot may be reused once its
completion entry has been written.

To receive SEND messages, you write receive WQEs and ring a ``DB_RQ``
doorbell with the producer index one past the last. The engine prefetches
up to four receive WQEs per QP. SEND message ``ssn`` uses receive WQE index
``ssn mod 2^16``, so receive WQEs are consumed one per SEND message in
message order.

WRITE
-----

The requester sends the message of ``len`` bytes read from ``laddr``
(translated with ``lkey`` in the QP's domain) to ``raddr`` at the peer. The
responder checks ``rkey`` for each packet and places its payload at the
packet's ``raddr``. A WRITE with immediate consumes no receive WQE and
gives the responder a completion entry with the immediate data when the
whole message has been received.

SEND
----

The requester sends the message like a WRITE, with the SEND extension. The
responder places each packet at receive WQE ``addr`` plus the packet's
``offset``, translated with the receive WQE's ``lkey`` and the QP's domain,
and the region must grant ``local_write``. When the whole message has been
received, the responder writes a completion entry for the receive WQE. The
message must fit in the receive buffer.

READ
----

The requester sends a READ request for ``len`` bytes at ``raddr``. The
responder checks ``rkey`` for the whole range and the ``remote_read`` right,
reads the memory, and sends the READ responses. The requester places each
response's payload at ``laddr`` + (request start within the WQE) +
``offset``, translated with ``lkey`` with ``local_write``. Responses are
matched to the request by ``tag`` and by the base header's ``psn``, which
the responder copies from the request, and may be placed in any order. This
engine's requester forms the tag from the request's table entry and a
generation number that changes each time the entry is reused, so a response
left over from an earlier request of the same entry names no outstanding
request. A duplicate, late or stale response (a tag or PSN that names no
outstanding request, or an offset already received) is dropped and counted
in RX_STALE.

When responses of a request are missing after its last response has arrived,
or when the QP times out with the READ incomplete and not marked
(`Retransmission and congestion`_), the requester re-requests each missing
range. A re-request carries the original request's PSN, ``raddr``
plus the range's offset, the range's length, the same ``rkey`` and ``tag``,
and the range's offset in ``offset``. No new PSN is used. The responder
executes it as a duplicate READ and answers with responses whose ``offset``
counts from the original request. A re-request, or a READ or atomic sent
again whole, that still waits for the transmit port when its request
completes or fails is withdrawn and never sent, and so is a whole resend
that an ACK covers meanwhile. A re-request of an incomplete READ or atomic
is also withdrawn once the acknowledged PSN has passed the request, unless
a timeout's round asked for it or the request's last response has arrived.

Atomics
-------

An atomic works on the 8-byte value at ``raddr``, which must be a multiple
of 8, read and written little endian. Compare-and-swap writes ``swap_add``
when the value equals ``compare``. Fetch-and-add writes the value plus
``swap_add`` modulo 2^64. Both return the original value, which the
requester writes to ``laddr``. The responder executes atomics to one address
one at a time, so they are atomic against the other atomics of this engine.
AXI4 has no atomic operation, so a write by any other agent between the
engine's read and write can be lost.

Replay records
--------------

The responder keeps the results of a QP's atomics in four replay records,
which live in the REC part of the QP's context line (`Context line`_) and
travel with it between the cache and host memory. A new atomic takes a
record, with its PSN and ``done`` clear, when it is accepted, at ``epsn`` or
held ahead of it. It takes a record that is not valid if there is one, the
lowest numbered first, and otherwise the record whose PSN is the oldest
(counted from ``epsn``, within half the PSN space). A copy of an atomic held
ahead of ``epsn`` finds its original's record and takes no other.

The requester keeps at most four atomics of a QP incomplete. It sends
atomic ``k + 4`` only once the response of atomic ``k`` is complete. Of any
five atomics the responder has received, the oldest was therefore complete
before the newest was sent, so the record that a new atomic takes over
always belongs to an atomic whose result the requester holds. A requester
that breaks this rule may lose the answer to a duplicate, but no atomic is
executed twice.

When the atomic's memory write has its response, the responder sends the
atomic response and an atomic-done event. The event writes the original
value into the record and sets ``done``, but only while the record still
holds the atomic's PSN, so a result that comes back after its record has
been given to a later atomic is not written. When the QP's line has left
the cache meanwhile, the event reads it back like any request. The
response and the event leave together, so a duplicate that arrives before
the event has written the record finds ``done`` clear and is dropped. The
requester's next timeout asks again.

A duplicate atomic older than ``epsn`` is compared with the PSN of all four
records:

.. list-table:: Duplicate atomic older than ``epsn``
   :header-rows: 1
   :widths: 40 60

   * - Record found
     - Outcome
   * - A valid record with the PSN and ``done`` set
     - Answered with an atomic response carrying the stored value. Nothing
       is executed.
   * - A valid record with the PSN and ``done`` clear
     - Dropped without an answer, because the response of the first
       execution is still to come
   * - No valid record with the PSN
     - Dropped without an answer as a stale copy. Either the requester
       already holds the result, or the atomic was held ahead of ``epsn``,
       has just been passed and has not yet taken its record, so its own
       response is still to come.

Every such duplicate is counted in RX_DUPLICATES. One that is answered is
also acknowledged like any other duplicate, and one that is dropped is not.
An answer from a record takes no READ response entry and waits for no
placement.

A request of the QP that passes steps 1 and 2 of the request checks
(`Checks at HEAD`_), whatever its class, clears every valid record whose PSN
is before the request's ``oldest_psn``. It does so only when that
``oldest_psn`` is not after ``epsn`` and at most 255 before the request's
own PSN, so a stale packet dropped as outside the window, or one with a
corrupt ``oldest_psn``, never clears the record of a result the requester
still waits for. This keeps the PSNs held in the records unique in the
window, so a record never answers a new atomic of the same PSN after the
24-bit wrap. The record of a QP's last atomic stays valid until a later
request clears it. It takes no space that another QP needs.

Placement
---------

The responder writes a packet's payload to host memory as it arrives,
before its CRC is known, with byte strobes for unaligned heads and tails.
The payload of a packet that fails its CRC or has a MAC error may therefore
already be in memory. It is never committed: its PSN is not marked, so the
sender retransmits it and the good copy overwrites the same bytes. A
duplicate is never placed, so the bytes of a committed packet are never
written again. Memory under a message is final once the message's last
packet has been committed and its writes have their responses. An ACK may
leave before the writes it covers have their responses, so check memory at
a completion, or after the traffic has stopped.

Completions
-----------

The requester writes one entry per WQE to the send queue's CQ
(``sq_cqn``), in WQE order. A WQE completes when the oldest unacknowledged
PSN moves past its last packet. For a WRITE or SEND this happens when every
packet has been acknowledged. For a READ or atomic it happens when its
response is complete and every earlier WQE has completed, because an
incomplete READ or atomic holds the oldest unacknowledged PSN. The entry of
a READ or atomic is written after the response data has its write
responses. Because the recorded oldest PSN moves in steps (`Messages and
packets`_), an entry can follow the ACK that completes its WQE by a few
operations of the QP.

.. list-table:: Requester entry
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - ``opcode``
     - The WQE opcode for a READ, compare-and-swap or fetch-and-add that
       completed OK. 0xFF for WRITE and SEND entries and for every entry with
       an error status, because the engine does not keep their opcode.
   * - ``status``
     - OK, or the error status of `Error state`_
   * - ``recv``, ``imm_valid``
     - 0
   * - ``qpn``
     - Local QPN
   * - ``wqe_index``
     - The WQE's index
   * - ``byte_len``, ``imm``
     - 0

The responder writes an entry to the receive queue's CQ (``rq_cqn``) for
every SEND and WRITE with immediate message, in message order, when
``epsn`` moves past the message's last packet. No later packet, doorbell or
other operation of the QP is needed for it.

.. list-table:: Responder entry
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - ``opcode``
     - 2 (SEND), 3 (SEND with immediate) or 1 (WRITE with immediate). 0xFF
       in a flushed entry.
   * - ``status``
     - OK, or the error status of `Error state`_
   * - ``recv``
     - 1
   * - ``imm_valid``
     - 1 for the immediate opcodes
   * - ``qpn``
     - Local QPN
   * - ``wqe_index``
     - The receive WQE's index for a SEND, 0 for a WRITE with immediate
   * - ``byte_len``
     - Message length: the last packet's ``offset`` plus its payload for a
       SEND, ``msg_len`` for a WRITE with immediate
   * - ``imm``
     - Immediate data from the last packet, else 0

Every completion entry is written only after every payload write that was
handed a placement ticket before it has its write response (`Ordering and
contention`_).

A receive completion is handed to the completion writer 3 cycles after the
execute stage that moves ``epsn`` past the message's last packet, behind at
most 31 earlier responder completions. The responder's completion queue
drains into the completion writer on its own, one entry a cycle whenever
the writer takes one, so no later operation of the QP or of any other QP
is needed. While the writer does not take entries, pipeline A stops taking
operations once the queue holds 18, and the queue never loses one. Take a message whose last packet arrives at ``epsn`` and needs no
receive WQE read (a WRITE with immediate, or a SEND whose WQE is loaded).
With the CQ not full, host memory answering every write within 64 cycles and
no traffic other than the QP's own, the write of its completion entry starts
(``AWVALID`` on the DMA port) within 256 cycles after the last beat of that
packet on the receive stream.

Completion queue doorbells and events
-------------------------------------

A ``DB_CQ`` doorbell carries the new consumer index and the arm bit. The
CQ is full when the number of entries written minus the consumer index is
``2^log_size``. A completion for a full CQ is dropped, counted in
CQ_OVERFLOWS, and the CQ's overflow flag is set. When the flag goes from 0
to 1 the CQ's vector is raised, armed or not. The flag stays set until the
CQ table entry is written again.

An armed CQ raises its vector once, for the first completion entry written
after the arm, and then disarms. The MSI write is issued after the
completion entry's write response. A doorbell that arms a CQ whose written
entries are not all consumed (the consumer index after the doorbell differs
from the entries written) raises the vector at once and disarms. The CQ
doorbells and completions of one CQ are handled one at a time in arrival
order, and a doorbell goes ahead of a completion that arrives in the same
cycle. So each arm gives exactly one MSI write, however the arm and a
completion meet. A doorbell for a CQ that is not valid is ignored.

Every MSI write waits until every completion entry write issued before it
has its write response, not only the entry that raised it. Several CQs may
share a vector, and each of their events writes its own MSI. The
``solicited`` flag of a packet has no effect on events.

Queue pair states and commands
==============================

A QP's state is the ``state`` field you write in CFG, combined with the two
error bits the engine keeps in RSP and REQ.

.. list-table:: QP states
   :header-rows: 1
   :widths: 16 84

   * - State
     - Behaviour
   * - RESET
     - Every packet for the QP is dropped and counted in RX_DROP_QP_STATE,
       with no ACK or NAK. Send and receive doorbells are ignored and nothing
       is sent. A timer expiry frees the QP's timer entry.
   * - READY
     - Normal operation
   * - ERROR
     - As described in `Error state`_. A QP is in error on one side when
       CFG ``state`` is ERROR or that side's ``error`` bit is set. The engine
       sets both bits when either side fails.

You issue a command by writing QP_CMD with the QPN and the command.
QP_CMD_STATUS.BUSY is set by the write and clears when the command is done,
and QP_CMD_STATUS.ERROR then tells whether it failed. A QP_CMD write while
BUSY is ignored, and so is command code 3.

.. list-table:: QP commands
   :header-rows: 1
   :widths: 14 86

   * - Command
     - Effect
   * - LOAD (0)
     - Reads the line into the cache if it is not cached. Done at once when
       the line is cached or already being read, otherwise when the line
       has been written into the cache. A QP that is not loaded is read on
       its first use anyway, so LOAD is a prefetch. On a failed line
       (`Context errors`_) LOAD ends with QP_CMD_STATUS.ERROR.
   * - MODIFY (1)
     - Reads CFG again from host memory into the cache. Operations of the
       QP that reached the cache before the command use the old CFG. Later
       ones wait until both copies of CFG have been replaced and then use
       the new one. RSP, REC and REQ are kept, except when the cached CFG
       ``state`` is RESET or the line is failed (`Context errors`_). The
       whole line is then read and replaces every bank. If the new
       ``state`` is ERROR, the QP then enters the error state on both sides
       with status FLUSHED, and its posted receive WQEs are flushed at
       once, without waiting for a packet or doorbell of the QP. If the new
       ``state`` is RESET, the out-of-order and retransmission bitmaps,
       message-end records, receive WQE buffer entries and READ response
       entries the QP holds are returned to their pools at once. A QP that
       is not cached is first read into the cache whole, as by a LOAD, so
       the fill gives it the new CFG. If the QP is then out of READY or in
       error, its pool entries are returned as by a DESTROY, and a QP in
       ERROR has its posted receive WQEs flushed. If the read gets an error
       response, the line is failed (`Context errors`_) and the command
       ends with QP_CMD_STATUS.ERROR. Done when the new CFG is in use, or on
       a QP that was not cached, once the entries have been returned.
       Before you move a QP from
       RESET back to READY, write its whole line again, REC included, and
       set its peer up again too, because requests held when it was reset
       were discarded. Note that an eviction between that write and the
       MODIFY writes the old RSP, REC and REQ over the new line. Issue
       DESTROY before you write the line when other QPs of its cache set
       may miss in that time.
   * - DESTROY (2)
     - Later operations of the QP wait. Unless the QP is in READY and not
       in error, every pool entry that RSP and REQ name (out-of-order and
       retransmission bitmaps, message-end records, receive WQE buffer
       entries and READ response entries) is returned, and RSP and REQ are
       cleared of them. A QP in READY keeps them. Every pin on the slot then
       drains. A QP in the scheduler's ready set is released after its
       current packet, and a QP out of READY or in error is released as
       soon as it has no packet in flight. The scheduler issues nothing
       more for a released QP that is out of READY or in error, so only
       the QP's own packets, doorbells and timer expiries read its line
       again. RSP, REC and REQ are written back if they changed
       since the line was read, and the line is removed from the cache.
       Done after the write-back's response, or at once when nothing needed
       writing. The waiting operations then read the line again and run.
       A QP that is not cached is first read into the cache, as by a LOAD,
       and then destroyed in the same way, so the pool entries that its
       line names are returned. If that read gets an error response, the
       failed line is removed without a write-back and the command ends
       with QP_CMD_STATUS.ERROR.

While the QP has a packet between its HEAD and its TAIL, or a fill in
progress, a MODIFY or DESTROY is retried every 16 cycles, so a command takes
effect between two packets and never inside one. A MODIFY or DESTROY of a
QP that is not cached, while every way of its cache set holds a failed line
(`Context errors`_), is done at once without reading the line, because no
way can take it.

A DESTROY of a QP in READY that is not in error returns nothing, as an
eviction does. Its bitmaps hold the marks of the packets that the peer's
SACK ranges have acknowledged and of the packets that this side has told
the peer it received, and with them gone the QP would send acknowledged
packets again, or wait for packets that the peer will never send again.
The QP reads its line again at its next operation and carries on where it
stood, so a DESTROY neither stops a live QP nor loses its state. To stop a
QP, move it to ERROR or RESET by MODIFY.

A DESTROY of any other QP always writes the line back, because returning
its pool entries changes RSP and REQ. After the write-back the copy in host
memory names no pool entry, so a QP whose line is read again after such a
DESTROY cannot take back an entry that another QP now holds.

Context errors
--------------

QP_CMD_STATUS.ERROR is set when the read or write-back that a command waits
for gets an error response. Fills and write-backs fail the same way without
a command.

A fill that gets an error response (``RRESP`` SLVERR or DECERR on any of
its beats) makes the line a failed line. The engine places the line in the
cache as if host memory had held zeros, so CFG ``state`` reads RESET and
RSP, REQ and REC are 0, and it marks the slot failed. Then:

* STATUS.DMA_ERROR is set, and so is CTX_ERR_STATUS.VALID with the QP in
  CTX_ERR_QPN, unless VALID was already set, in which case
  CTX_ERR_STATUS.MORE is set and CTX_ERR_QPN keeps the first QP. When VALID
  goes from 0 to 1 and CTX_ERR_VECTOR.ENABLE is 1, the MSI vector in
  CTX_ERR_VECTOR.VECTOR is raised once (`MSI vector entry`_).
* Every operation that waited for the fill is counted once in
  CACHE_DROP_MISS, a packet with a HEAD and a TAIL counting as one, and
  then runs on the failed line in arrival order, as for
  a QP in RESET (`Queue pair states and commands`_). A waiting packet is
  dropped and counted in RX_DROP_QP_STATE with no ACK or NAK, and its cells
  are freed. A doorbell is ignored. A returned receive WQE frees its buffer
  entry. Nothing is sent and no completion entry is written.
* Packets of the QP that wait in a lane for a receive WQE (`Waiting for a
  receive WQE`_) are dropped in the same way, in arrival order, once an
  operation of the QP has found the failed line, and the lane is given back.
  Other QPs, including those of the same set, are not held up.
* Unlike a QP in RESET, the QP keeps what the line in host memory still
  names, so that a MODIFY that reads the line lets the QP resume. A timer
  expiry puts its entry back on the wheel 256 ticks later instead of
  freeing it, and the READ and atomic requests of the QP stay in the
  requester's outstanding-request table.
* Later operations of the QP find the failed line and run on it in the
  same way, but are not counted in CACHE_DROP_MISS.
* A LOAD that waited for the fill ends with QP_CMD_STATUS.ERROR.

CTX_ERR_QPN and CTX_ERR_STATUS record the first failed fill only, so that
the QP in CTX_ERR_QPN is the one whose failure raised the vector. When MORE
is set, other lines have failed since, and you find them with LOAD. A LOAD
of a failed line ends with QP_CMD_STATUS.ERROR, and a LOAD of any other line
ends without it, so issuing LOAD for each QP in use names every failed QP.
The line stays failed after the LOAD.

A failed line is never written back and never chosen as a victim, so the
QP stays refused until you issue MODIFY or DESTROY for it. No miss entry,
pending entry or timer entry stays taken. Because a failed line holds its
way, a set whose four ways hold failed lines cannot take another line until
you issue one of the commands. A received packet that misses in such a set
is dropped at its HEAD and counted in CACHE_DROP_MISS, so it takes no
pending entry, and the peer sends it again later. Doorbells and timer
expiries of the QPs of that set wait for the commands.

.. list-table:: Commands on a failed line
   :header-rows: 1
   :widths: 14 86

   * - Command
     - Effect
   * - LOAD
     - Done at once with QP_CMD_STATUS.ERROR, and the line stays failed
   * - MODIFY
     - Reads the whole line (bytes 0 to 319), not only CFG, and replaces
       every bank. On success the slot is no longer failed, and the QP runs
       with the line as host memory holds it. On an error response the
       line stays failed (all zeros again) and the command ends with
       QP_CMD_STATUS.ERROR.
   * - DESTROY
     - Removes the line without a write-back. The next operation of the
       QP reads the line again.

A MODIFY of a line that is not failed whose CFG read gets an error response
makes the line failed as well, and is recorded in CTX_ERR_QPN and
CTX_ERR_STATUS like a fill. Its CFG copies become zeros (RESET), RSP, REQ
and REC are kept in the cache but are never written back, and the command
ends with QP_CMD_STATUS.ERROR. As for a MODIFY to RESET, the READ and
atomic requests the responder holds for the QP are freed.

The operations answered on the failed line are lost to the connection,
just as for a QP moved to RESET. To bring the QP back, write its whole line
again, REC included, set its peer up again, issue MODIFY and ring its send
and receive doorbells again. Pool entries that the QP held in the lost RSP
and REQ stay taken (`Known issues`_).

A write-back that gets an error response sets STATUS.DMA_ERROR, and the
RSP, REQ and REC it carried are lost. A DESTROY that waits for it ends with
QP_CMD_STATUS.ERROR. CTX_ERR_STATUS does not record write-back errors.

A command does not stop traffic. Packets, doorbells and timer expiries that
arrive for the QP during or after a DESTROY find it missing and read the
line again, so DESTROY alone loses nothing. To retire a QP, write ``state``
RESET (or ERROR) into CFG and issue MODIFY, wait until the peer has stopped,
then issue DESTROY. To reuse it, write the whole line again. A QP that had
packets outstanding at the MODIFY keeps its timer entry until the entry
expires, up to ``timeout_ticks`` ticks after the MODIFY. An expiry after the
DESTROY reads the old line back into the cache, where it hides the line you
write for reuse, so wait that long before you issue DESTROY. A QP moved to
ERROR writes its flush completions at that expiry, so you can wait for them
instead. After a MODIFY
from RESET to READY, ring the send and receive doorbells again (the same
producer indices are enough), because those rung in RESET were ignored.

Sequence tracking at the responder
==================================

Received requests are handled per QP in arrival order. A packet of four
beats or more is handled in two steps: at its HEAD, once its headers have
been checked, and at its TAIL, once its CRC and MAC status are known. A
packet of up to three beats is handled in one step when its CRC is known,
and nothing at all happens for it when the CRC or MAC status is bad. The
HEAD decisions rely on the header checksum, so a bad CRC found at the TAIL
only prevents the commit.

Classification
--------------

At its HEAD, the PSN ``p`` of a request is compared with ``epsn``. Let
``d = (p - epsn) mod 2^24``.

.. list-table:: Classes of a request PSN
   :header-rows: 1
   :widths: 30 30 40

   * - Condition
     - Class
     - Action
   * - ``d`` = 0
     - New, in order
     - Accepted if the checks below pass
   * - ``d`` in 1 to 255, not marked
     - New, out of order
     - Accepted if the checks below pass and a bitmap is held or can be
       borrowed
   * - ``d`` in 1 to 255, marked
     - Duplicate, ahead of ``epsn``
     - Not placed or executed, ACK at once
   * - ``d`` in 2^23 + 1 to 2^24 - 1 (``p`` before ``epsn``)
     - Duplicate, older than ``epsn``
     - Not placed, ACK at once. A READ is executed again and an atomic is
       answered from its replay record (`Replay records`_).
   * - ``d`` in 256 to 2^23
     - Outside the window
     - Dropped, counted in RX_DROP_WINDOW, no ACK

A duplicate is counted in RX_DUPLICATES. A duplicate READ or atomic that is
marked but still ahead of ``epsn`` is only acknowledged, whatever range a
READ re-request names. The held original has been accepted and waits to be
executed in PSN order, behind the requests before it, and it answers every
range of the READ when it runs. Executing the duplicate at once would
answer the request twice, once with data from before the earlier WRITEs.
Only a duplicate older than ``epsn`` is executed again (READ) or answered
from its replay record (atomic), and a duplicate atomic that finds no done
record is dropped without an answer (`Replay records`_).

Checks at HEAD
--------------

A request is checked in this order, and the first failure decides the
outcome.

.. list-table:: Request checks
   :header-rows: 1
   :widths: 5 45 50

   * - Step
     - Condition
     - Outcome when it fails
   * - 1
     - The QP is READY and neither error bit is set
     - Dropped, RX_DROP_QP_STATE, no ACK
   * - 2
     - The PSN is not outside the window
     - Dropped, RX_DROP_WINDOW
   * - 3
     - The opcode is allowed by the QP's ``remote_write``, ``remote_read``
       or ``remote_atomic`` bit (SEND needs none)
     - Invalid-request NAK, QP to error, RX_ACCESS_ERRORS
   * - 4
     - The length rules hold: a FIRST or MIDDLE packet carries exactly the
       QP's MTU, a LAST or ONLY packet at most the MTU, and a READ asks for 1
       to 256 MTUs
     - Invalid-request NAK, QP to error, RX_ACCESS_ERRORS
   * - 5
     - The region check of ``rkey`` passes for the packet's range (WRITE:
       its payload, READ: ``len`` bytes, atomic: 8 bytes at a multiple of 8)
       with the right the opcode needs
     - Access NAK, QP to error, RX_ACCESS_ERRORS
   * - 6
     - An out-of-order packet finds a bitmap (its QP's, or one borrowed from
       the pool of 256)
     - Dropped, RX_DROP_NO_BITMAP. The first such packet at an ``epsn``
       draws one sequence NAK carrying ``epsn``, and later ones are dropped
       silently until ``epsn`` moves.
   * - 7
     - A SEND finds its receive WQE posted: ``rq_producer`` minus ``ssn mod
       2^16``, modulo 2^16, is in 1 to 2^15 - 1
     - Receiver-not-ready NAK naming the PSN, dropped, RX_DROP_RNR
   * - 8
     - The pooled resource the packet needs is free: the fetched receive
       WQE of a SEND, a message-end record for the last packet of a SEND or
       WRITE with immediate, or a READ response entry for a READ or atomic.
       A READ or atomic ahead of ``epsn`` also needs its QP to hold fewer
       than eight entries ahead of ``epsn``. A WRITE or SEND also needs room
       in the responder's list of 64 failed translations, which is short
       only while many translations have failed or are not yet known.
     - Selective NAK naming the PSN, dropped, RX_DROP_RESOURCE. A SEND
       whose receive WQE is being read waits instead (`Waiting for a
       receive WQE`_).
   * - 9
     - A SEND packet's ``offset`` plus its payload length is at most its
       receive WQE's ``len``
     - Invalid-request NAK, QP to error, RX_ACCESS_ERRORS. The receive WQE
       completes with status remote invalid request.

The outcomes given for steps 3, 4, 5 and 9 are those of a request at
``epsn``. A request ahead of ``epsn`` that fails one of these steps is
dropped and counted in RX_DROP_NO_BITMAP. It takes no bitmap and no pooled
resource, and when its QP holds no bitmap it draws the sequence NAK of step
6, once per ``epsn``. Its QP stays READY, so the requests before it are
still placed and completed. The requester sends it again for the hole that
the ACKs show, or on its timeout, and when it arrives at ``epsn`` its checks
run again and give the NAK and the error of the table. A request behind the
refused one that arrives before that is accepted as usual, so it may
already be placed when the QP enters the error state, although its WQE
completes FLUSHED.

Steps 3 to 9 apply to new packets. A duplicate READ older than ``epsn`` also
needs step 5 and a READ response entry. When no entry is free it is dropped
without a NAK and counted in RX_DROP_RESOURCE, and the requester's timeout
asks for it again. The duplicate class is decided before the checks of
steps 3 to 9.

A packet at ``epsn`` is never refused for a pooled resource that packets
behind it hold. One READ response entry is kept for the request at
``epsn``: an out-of-order READ or atomic (or a duplicate READ) takes an
entry only while at least two are free, and the request at ``epsn`` may take
the last one. An out-of-order READ or atomic also takes an entry only while
its QP holds fewer than eight held ones, so a peer that stops behind a lost
packet keeps at most eight entries until its hold periods end. A requester
that loses its first READ and sends 31 more gets a selective NAK for the
ones after the eighth, and the first READ finds the entry kept for
``epsn``. A message end at ``epsn`` completes at once and takes no
message-end record. An out-of-order message end takes a record only while
at least two are free and its QP holds fewer than eight, and a HEAD refused
this way refuses its TAIL too.

Waiting for a receive WQE
-------------------------

A SEND whose receive WQE is posted and being read from host memory is
neither dropped nor answered. The packet waits in one of 8 lanes of 32
packet events, and every later packet event of its QP joins the same lane
in arrival order, whatever its opcode. Its cells stay in the receive buffer.
When a receive WQE of the QP has been read, or the QP leaves READY or enters
error, the lane's events are handled again in order, as if they had just
arrived. A SEND that still finds its WQE missing waits again with the
events behind it. The lane is given back when its last event has been
handled. A QP holds at most one lane, and its packets are never answered
out of order.

A lane is named only in the QP's RSP. When an operation of the QP finds an
RSP that names no lane, as on a failed line (`Context errors`_), the lane's
events are handed back in order as new arrivals and the lane is given back
once the last has been read. On a failed line they are then dropped like
any packet of a QP in RESET.

The WQE of a SEND at ``epsn`` is normally being read or already read when
the SEND arrives, because every earlier SEND has completed and up to four
WQEs past the last completed one are read ahead. Such a SEND then waits for
at most one host-memory read, and never for a timeout or a NAK round trip. A SEND ahead of ``epsn`` waits only when its
WQE read has already been issued, and is otherwise dropped as below.

The 64 buffer entries are shared, so QPs that hold fetched WQEs but
receive nothing give them back when another QP needs an entry. While a
fetch finds every entry taken, the engine asks the QPs that hold entries
no SEND has used, one at a time, to give them back. A QP gives back the
WQEs after ``rq_consumer`` first, and the WQE at ``rq_consumer`` when it is
the only one left. A QP with a HEAD waiting for its TAIL, packets waiting
in a lane or a SEND end held ahead of ``epsn`` keeps its WQEs. A SEND that
finds its WQE given back, or not fetched because the fetch queue was full,
starts the read and is handled as a SEND that finds no lane.

A SEND that should wait is dropped without a NAK, counted in
RX_DROP_RESOURCE, and sets ``recv_wait`` when all 8 lanes are held by other
QPs. The next receive WQE that arrives for the QP then draws one sequence
NAK carrying ``epsn``, so the requester goes back once the WQE is there. A
HEAD or FULL event that finds its QP's lane full (one place is kept for the
TAIL of a waiting HEAD) is dropped without a NAK and counted in
RX_DROP_RESOURCE, and the requester recovers it like a lost packet.

Commit
------

An accepted packet gets a placement ticket and its payload is placed. At its
TAIL, with a good CRC and no MAC error, it is committed once the
translations of its payload are known: an in-order packet
advances ``epsn`` past itself and past every marked PSN that follows, and an
out-of-order packet is marked in the bitmap. The bitmap goes back to the pool
when ``epsn`` has caught up. With a bad CRC or a MAC error nothing is
committed. A packet whose translation fails is never committed: no ACK
covers it, the access NAK names its PSN, the QP enters the error state, and
no receive completion of the QP from that packet on has status OK. A failed
translation is reported at once, also for a packet ahead of ``epsn``, whose
access NAK then carries ``cum_psn`` = ``epsn`` - 1 (`Known issues`_).

An out-of-order READ or atomic is accepted, marked and held. Requests are
executed in PSN order: a held request runs when ``epsn`` moves past it. A
held READ or atomic occupies a READ response entry, and an atomic at
``epsn`` takes one for its memory access. An out-of-order message end that
needs a completion is held the same way in its message-end record, and its
completion entry is written when ``epsn`` moves past it, so receive
completions of a QP are written in PSN order. The record is freed then, or
when its TAIL fails its CRC or MAC check, or when the QP enters the error
state.

A READ response entry is freed when the last response of its READ has been
handed to the transmit path, or when the atomic's response has and its
atomic-done event has entered the receive context pipeline. A READ or atomic
that fails keeps its entry until its error has entered that pipeline. Requests run
in the order in which ``epsn`` passes them. A READ reads memory only after
every earlier atomic of its QP has its write response, so it sees their
results, and an atomic reads its word only after every earlier atomic to the
same 8-byte word has its write response. Held entries of a QP are also freed
when a MODIFY moves the QP to RESET or ERROR, or when the QP enters the error
state for any other cause, so a peer that gives up never leaves entries
behind.

A peer can also stop without telling the responder, for example when it
reaches its retry limit while a packet before its held requests is lost. A
held entry therefore ages in hold periods of 2^24 cycles (31.5 ms at
533 MHz), and every move of its QP's ``epsn`` starts it again. When an entry
has been held over the end of three periods, which is 2 to 3 periods after
``epsn`` last moved, its QP enters the error state (`Error state`_) and
frees the entry. A peer that still retransmits moves ``epsn`` long before
that, provided its ``timeout_ticks`` times the tick period is well below
one hold period.

An entry whose reads are still on AXI at that moment is freed only
after its last read response, and an atomic's only after its write
response. The data is discarded. Nothing more is
sent for the QP, except at most one response that was already waiting at
the framer.

A READ takes its data when it runs, so it can observe a WRITE or an atomic of
its own QP that follows it in PSN order, unless the requester fenced the later
WQE. This happens when a READ response is lost and the re-request runs after
the later request has been placed or executed, and also when a long READ is
still reading while a later atomic runs. You fence the later WQE (``fence`` in
the send WQE) when the READ must see only the older data.

A packet with CE (`Ethernet, IP and UDP`_) that passes step 1 makes the QP
send a CNP, whatever its class.

Acknowledgment
==============

The responder sends an ACK at once when a packet with ``ack_req`` is
committed, when a duplicate arrives (except the dropped duplicates of
`Sequence tracking at the responder`_), and when a committed out-of-order
packet finds the PSN before it unmarked (a hole newly found). While the QP
holds a bitmap, every committed packet is acknowledged at once. Otherwise it
coalesces: an ACK is sent when ACK_COUNT packets have been committed since
the last ACK, or ACK_TIME ticks after the first of them was committed,
whichever comes first. An ACK or NAK sent for any reason resets both.

Every ACK-opcode packet, ACK or NAK, carries:

* ``cum_psn`` = ``epsn`` - 1,
* in ``sack_count`` and the ranges, the first four runs of marked PSNs above
  ``epsn``, lowest first (none when the QP holds no bitmap),
* the syndrome, and in ``nak_psn`` the PSN the NAK names (``epsn`` in an
  ACK).

.. list-table:: NAKs sent by the responder
   :header-rows: 1
   :widths: 24 38 38

   * - Syndrome
     - Sent when
     - ``nak_psn``
   * - Sequence NAK
     - An out-of-order packet finds no bitmap, or fails step 3, 4, 5 or 9
       of the request checks while its QP holds none, once per ``epsn``, or
       a receive WQE arrives after a SEND was dropped for want of it
     - ``epsn``
   * - Selective NAK
     - A valid packet is dropped for lack of a pooled resource
     - The packet's PSN
   * - Receiver-not-ready NAK
     - A SEND has no receive WQE posted
     - The packet's PSN
   * - Access NAK
     - The request at ``epsn`` fails its region check at HEAD, or the
       responder's placement or a READ or atomic fails its translation or
       gets a DMA error
     - The packet's PSN, or ``epsn`` when a write response reports the
       error after the packet was committed
   * - Invalid-request NAK
     - The request at ``epsn`` fails step 3, 4 or 9 of the request checks
     - The packet's PSN

Every NAK is sent at once. ACKs, NAKs and CNPs leave ahead of every other
frame waiting to be sent, but never interrupt a frame.

Congestion notification
-----------------------

A request with CE makes its QP send a CNP when CNP_INTERVAL ticks or more
have passed since its last CNP (``cnp_time``), so a QP sends at most one CNP
per interval. ``cnp_time`` starts at 0, so CNPs can be suppressed during the
first interval after the engine leaves reset.

Retransmission and congestion
=============================

The requester keeps, per QP, the next PSN, the cumulative acknowledged PSN,
a bitmap of PSNs selectively acknowledged (borrowed from its own pool of 256
on the first hole) and the oldest unacknowledged PSN.

.. list-table:: Requester reactions
   :header-rows: 1
   :widths: 24 76

   * - Received
     - Reaction
   * - ACK
     - ``cum_psn`` + 1 becomes the acknowledged PSN if it is after the
       current one and not after the next PSN. SACK ranges inside the window
       are marked. A hole is an unmarked PSN at or after the acknowledged
       PSN and before the highest marked one. Holes are retransmitted at
       once, each once per recovery round. A round starts when an ACK first
       shows a hole and ends when the cursor reaches ``round_end``. A round
       started by holes covers the PSNs from the later of the acknowledged
       PSN and the end of the previous round up to the highest mark, and it
       ends as soon as its holes are queued. An ACK after the end that still
       shows holes starts a new round over the PSNs the last round did not
       cover, so a hole already resent waits for the timeout.
   * - Sequence NAK
     - As an ACK, then go-back: every unmarked PSN from ``nak_psn`` up to
       the next PSN is sent again in order. A PSN that an ACK covers while
       the round runs is left out, and the round goes on with the next PSN
       that is not covered. A sequence NAK that arrives
       while a recovery round is running acts only as an ACK.
   * - Selective NAK
     - As an ACK, then ``nak_psn`` alone is sent again at once, if it is at
       or after the acknowledged PSN, before the next PSN and not covered by
       a recovery round (before ``round_end``). A PSN less than 64 above
       the acknowledged PSN (as it was before the NAK) is sent again this
       way at most once per round, with or without a retransmission bitmap,
       and a second selective NAK for it in the same round waits for the
       timeout. For this rule a round lasts until a timeout, a go-back or
       the end of an RNR wait starts the next one. These resends are noted
       in REQ (``sel_notes``), and a PSN's note ends when the acknowledged
       PSN passes it. A PSN 64 or more above the acknowledged PSN is noted
       only in the QP's bitmap, which is borrowed with none noted. Without
       a bitmap, only a repeat of the last PSN resent this way
       (``sel_psn``) is dropped for such a PSN.
   * - Receiver-not-ready NAK
     - As an ACK, then the QP waits ``rnr_delay`` ticks and sends again
       from ``nak_psn`` (`Receiver-not-ready wait`_)
   * - Access NAK
     - As an ACK, then the QP moves to error with status remote access
       error.
   * - Invalid-request NAK
     - As an ACK, then the QP moves to error with status remote invalid
       request.
   * - CNP
     - The rate is cut (`Rate limiting`_).
   * - READ or atomic response
     - Acknowledges every PSN before the request's PSN, because the
       responder executes a request only at ``epsn``. The acknowledged PSN
       moves past the request on its first whole response with a good CRC,
       and the oldest unacknowledged PSN stays at the request until its
       response is complete. While the QP holds a retransmission bitmap,
       only ACKs move the acknowledged PSN.

An ACK whose ``cum_psn`` + 1 is after the next PSN acknowledges packets
never sent and is dropped and counted in RX_STALE, as is an ACK with an
unknown syndrome. An older ``cum_psn`` moves nothing back, but the ACK's
SACK ranges are still marked. With its bitmap pool empty, the requester
ignores SACK ranges and goes back to the acknowledged PSN instead, once per
acknowledged PSN, on the first ACK that reports a packet above it. Each such
go-back is counted in RETX_FALLBACKS.

A QP borrows a bitmap on the first ACK whose ranges reach into the span from
the acknowledged PSN to the next PSN, and returns it when the acknowledged
PSN reaches ``sack_end``, one past the highest marked PSN. A QP that moves
to error returns its bitmap on its next operation. A go-back, from a
sequence NAK, from the fallback or from a timeout, resends every PSN of its
round that is not marked.

A SACK mark on the PSN of a READ or atomic means that the responder holds
the request. The requester does not send it again while the mark stands,
and it stays unacknowledged until its response is complete. This holds in
every recovery round, a timeout's included, and for a selective NAK,
whether none, some or all of the request's responses have arrived. A copy
that reached the responder after it had executed the held request would be
executed again as a duplicate, and a READ would be answered twice. The
missing responses of a marked READ are re-requested when its last response
has arrived (`READ`_), and otherwise by the first timeout after the
acknowledged PSN has passed the request.

A retransmission reads its WQE and payload from host memory again. When
its payload is in the transmit buffer it is checked once more, the confirm,
and discarded if its PSN has been acknowledged or marked since it was chosen
or the QP has moved to error. A kept packet then waits for the framer, and
an ACK processed in that time still withdraws it when its cumulative PSN or
one of its SACK ranges covers the packet's PSN. The packet is committed to
the wire when the framer takes it, and from then on nothing stops it. At
most 16 transmit-idle cycles pass from the framer's take to the packet's
first beat. The time from an ACK to the last packet it can no longer stop is
bounded:

    **Rule RX-1.** A packet whose PSN an ACK covers, cumulatively or by a
    SACK range the requester marked, is a fault if its first transmit beat
    comes more than 64 transmit-idle cycles (cycles with
    ``tx_axis_tvalid`` low) after the ACK's last beat was taken on the
    receive port.

Cycles in which the port carries other frames or waits for
``tx_axis_tready`` are not counted, because ACKs, NAKs, CNPs and READ
responses leave ahead of retransmissions and a frame never pauses once it
has started. The rule holds while the ACK's QP is in the context cache and
no request received ahead of the ACK waits for the responder's pipeline. A
context miss adds the fill, and a held request holds the ACKs behind it.
SACK ranges that find the bitmap pool empty are not marked, so the packets
they cover can be sent again by the go-back that follows. A retransmitted
packet carries
the same PSN, opcode, extension and payload as the first copy and the
current ``oldest_psn``. The engine rebuilds it from the WQE it reads again
from the send queue, which gives its opcode, ``ack_req``, ``solicited``,
payload length and payload. A WQE in host memory must therefore stay
unchanged until its completion entry has been written.

Timeouts
--------

A QP with packets outstanding holds a timer entry, also while its context is
not cached. The deadline is set to the current tick plus ``timeout_ticks``
when a packet is sent while nothing was outstanding, when the oldest
unacknowledged PSN moves forward with packets still outstanding, and when a
timeout starts a round. A move by a response counts like one by an ACK, and
a move that reaches the next PSN writes that nothing is outstanding. A
packet counts as sent when the scheduler gives it its PSN, which can be
thousands of cycles before its first beat leaves the port when many QPs
share the port (about 5,000 cycles with 16 QPs starting 4 KB streams
together). Choose ``timeout_ticks`` times the tick period above that wait
plus the round trip. When the tick count reaches the deadline:

* if ``retry_count`` has reached ``retry_limit``, the QP moves to error
  with status retry limit exceeded,
* otherwise ``retry_count`` is incremented, and a new round starts at the
  oldest unacknowledged PSN and sends every PSN before the next PSN that is
  neither acknowledged nor marked. An incomplete READ below the
  acknowledged PSN is re-requested for its missing ranges, and an
  incomplete atomic is sent again.

Every timeout is counted in TIMEOUTS. Any forward move of the oldest
unacknowledged PSN clears ``retry_count``. While the oldest unacknowledged
PSN is an incomplete READ or atomic, every response of the QP also sets the
deadline again, and a whole response of that request with a good CRC and
MAC clears ``retry_count``, so a long READ whose data still arrives never
reaches its retry limit. A timeout and the ACK that fills
the hole can meet in one cycle. The two are handled one after the other in
the QP's pipeline, in either order, and in both orders no acknowledged
packet is sent again.

A timeout can be late but is never lost. The engine handles at most one
tick a cycle, and an expiry waits while its context pipeline is busy, so
with a very small TIMER_TICK or under heavy traffic a timeout comes after
its deadline.

Every drop that only a timeout recovers costs one retry. Besides a loss and
a premature timeout, this includes a packet refused ahead of ``epsn`` whose
one selective resend also arrives ahead of ``epsn``, and an out-of-order
packet dropped while a bitmap pool is empty. Set ``retry_limit`` with these
drops in mind. At the sizes of *Protocol models*, one loss, one premature
timeout and one such refusal already exhaust a limit of 2.

Receiver-not-ready wait
-----------------------

A receiver-not-ready (RNR) NAK tells the requester that the responder had
no receive WQE for a SEND. The requester then waits ``rnr_delay`` ticks and
sends again from ``nak_psn``. The NAK first acts as an ACK. It starts a wait
only when ``nak_psn`` is at or after the acknowledged PSN and before the
next PSN and the QP is not already waiting. Otherwise it acts only as an
ACK.

``rnr_count`` counts the waits since the acknowledged PSN last moved. Every
forward move of the acknowledged PSN clears it, and an RNR NAK that moves
it counts from 0. When an RNR NAK that would start a wait finds
``rnr_count`` equal to or above ``rnr_retry_limit``, the QP moves to error
with status 7 RNR retry limit exceeded. Otherwise ``rnr_count`` is
incremented, ``rnr_psn`` takes ``nak_psn``, ``rnr_wait`` is set and the
deadline becomes the current tick plus ``rnr_delay``. With a limit of
``L``, the QP therefore sends the refused PSN ``L`` more times and moves to
error on the ``L + 1``-th RNR NAK in a row.

While the QP waits:

* ACKs and sequence, selective and RNR NAKs act only as ACKs. SACK ranges
  are still marked and the acknowledged PSN still moves, but no recovery
  round, go-back or selective resend starts. A round that was running when
  the wait started has stopped. Access and invalid-request NAKs still move
  the QP to error.
* The deadline stays at the end of the wait. A move of the oldest
  unacknowledged PSN does not set it again.
* New packets are still sent while the window is open.

The wait ends early, with nothing sent again, when the acknowledged PSN
moves past ``rnr_psn`` or the QP moves to error.

The wait uses the QP's timer entry. When the tick count reaches the
deadline, ``rnr_wait`` is cleared, the deadline becomes the current tick
plus ``timeout_ticks``, and a round starts at ``rnr_psn`` that sends every
PSN before the next PSN that is neither acknowledged nor marked, as a
go-back does. The end of a wait is not a timeout, so it leaves
``retry_count`` as it is and is not counted in TIMEOUTS. RNR NAKs are
counted in NAK_RX.

The entry may already be in the wheel for a later tick when the wait
starts, and the wheel places no entry more than 256 ticks ahead. The first
packet sent again therefore leaves at least ``rnr_delay`` ticks after the
NAK is handled, and, apart from the lateness of `Timeouts`_, no later than
the larger of ``rnr_delay`` and 256 ticks after it.

Rate limiting
-------------

Each QP has a token bucket in REQ. With ``rate`` 0 and ``rate_cut`` 0 the
QP is not limited, and nothing below applies to it. A limited QP may start
a packet while its token level is above 0, and each packet takes its
payload length from the level, which may go negative. A retransmission is
charged one MTU at its confirm, because its exact length is known only once
its WQE has been read again. A retransmission adds one MTU to ``charge``
and does not bring the bucket forward. This holds for every retransmission,
whether a go-back, a recovery round's hole or a selective NAK chose it, and
also for one that is discarded after its confirm. ACKs, NAKs, CNPs and
responses are not limited.

A received CNP sets ``rate_cut`` and ``rate_time`` to the current tick and
increments ``rate_seq``. Before the QP's next packet the engine brings the
bucket forward to the current tick ``t``:

* The base rate is ``rate``, or RL_MAX_RATE when ``rate`` is 0, and the
  level before refill is ``tokens`` minus ``charge``, or RL_BURST when
  ``rate`` is 0. RL_BURST counts as at most 2^31 - 1.
* With ``rate_cut`` set, the new rate is RL_CUT times the base rate,
  divided by 256 and rounded down, and never below 1. ``rate_time`` is
  kept. The bucket refills at the new rate.
* Otherwise ``p`` is ``(t - rate_time)`` shifted right by RL_PERIOD, the new
  rate is the base rate plus ``p`` times RL_STEP, and ``rate_time`` moves
  on by ``p`` times 2^RL_PERIOD. A new rate at or above RL_MAX_RATE makes
  the QP unlimited again (``rate`` 0). The bucket refills at the base rate.
* The level becomes the level before refill plus ``(t - refill_time)``
  times the refill rate, capped at RL_BURST.

When the QP sends, REQ takes that level as ``tokens``, ``t`` as
``refill_time``, the new rate and ``rate_time``, clears ``rate_cut``,
increments ``rate_seq`` and sets ``charge`` to the packet's payload
length. Several CNPs that arrive before one packet cut the rate once.

A limited QP whose level is not above 0 leaves the scheduler's turns and
is released at a pacing deadline. The deadline may be early but never
late, so at a constant rate ``R`` the QP starts at most RL_BURST + ``R T``
+ one MTU of payload bytes over any span of ``T`` ticks. A packet is
counted when the scheduler starts it. Packets already started wait in the
transmit queue behind other QPs' packets, so they can reach the port after
a cut. Pacing handles at
most one tick a cycle, so with a very small TIMER_TICK or many QPs due in
one tick a release comes after its deadline.

Error state
===========

A QP moves to error on these causes, with the status given to the WQE the
error belongs to. A requester-side cause gives its status to the oldest
incomplete send WQE, whichever WQE it belongs to.

.. list-table:: Causes of the error state
   :header-rows: 1
   :widths: 50 50

   * - Cause
     - Status
   * - Access NAK received
     - 3 remote access error
   * - Invalid-request NAK received
     - 5 remote invalid request
   * - Retry limit reached
     - 4 retry limit exceeded
   * - RNR retry limit reached
     - 7 RNR retry limit exceeded
   * - Local translation failure (``lkey``, bounds, domain, page table) on
       transmit, on a READ or atomic result, or on SEND placement
     - 2 local access error
   * - DMA error response on the QP's traffic
     - 6 DMA error. For a receive WQE read, that receive WQE gets 6, and the
       responder sends an access NAK.
   * - Access or invalid request found by the responder (it sends the NAK)
     - 3 or 5 for the receive WQE in use, if any
   * - MODIFY with CFG ``state`` ERROR
     - 1 flushed
   * - Held READ or atomic requests waited too long for ``epsn`` (`Commit`_)
     - 4 retry limit exceeded, given to no WQE. The responder sends an access
       NAK.

The side that finds the error sets its bit and tells the other side, so
both sides of the QP are in error and both bits are written back with the
line. Each transition is counted in QP_ERRORS. A QP in error:

* sends nothing new and no retransmission, and no ACK or NAK beyond the
  one that reports the error,
* drops every packet that arrives for it, counted in RX_DROP_QP_STATE,
* discards read data for it that is still arriving on AXI, and frees its READ
  response entries after their last read response,
* writes completion entries for every WQE not yet completed, send and
  receive, one a cycle in WQE order, up to the last producer index it has
  been given. A send WQE whose packets were all acknowledged gets OK, the
  oldest incomplete send WQE gets the cause's status, and every later entry
  gets FLUSHED. WQEs posted later are flushed the same way.

The requester side of a QP that a MODIFY moved to ERROR enters the error
state on the QP's next received packet, send doorbell that adds WQEs,
retransmission turn or timer expiry.
A QP with packets or READ requests outstanding has its timer armed, so this
happens at the latest when the timer expires. Its flush then writes the
entries as above, with status FLUSHED for the oldest incomplete WQE. A QP
with nothing outstanding at the MODIFY is flushed only when a packet or a
send doorbell for it arrives.

A context write-back, a completion entry write or an MSI write that gets an
error response sets STATUS.DMA_ERROR and belongs to no QP. A context fill
that gets one makes its QP's line failed (`Context errors`_).

The connection's peer learns of the error only through the NAK the failing
side sends, if any. Otherwise it times out and reaches its own retry limit.
A payload write that gets an error response draws an access NAK only when
the responder's ACK queue has room at that moment. Under a storm of write
errors the peer of such a QP can therefore learn of the error by its
timeout instead.

Ordering and contention
=======================

This section gives the outcome wherever two requests meet on one address or
resource, or says that their order is free.

Placement tickets
-----------------

Every packet the responder places gets a placement ticket, handed out in the
order in which packets leave the receive context pipeline. A completion
entry, the reads of a READ response and the read of an atomic wait until
every ticket handed out before them has all its write responses. For a held
READ, atomic or message end, "before" means before the operation that
releases it, which is the commit that moves ``epsn`` past it. So a READ,
atomic or completion sees every WRITE and SEND placed earlier in PSN order
on its QP, and every payload placed earlier in that pipeline on any QP.
ACKs do not wait for tickets.

.. list-table:: Meeting points
   :header-rows: 1
   :widths: 35 65

   * - Requests
     - Outcome
   * - Two send doorbells to one QP
     - The later producer index wins, compared modulo 2^16. Arrival order
       does not matter.
   * - An inline doorbell and a fetch of the same WQE
     - Either copy may be sent. They must be identical.
   * - Send and receive doorbells of one QP
     - Independent. Their order is free.
   * - Doorbells of one kind
     - Handed on in arrival order
   * - A QP command during traffic
     - As in `Queue pair states and commands`_. Operations that reach the
       cache before the command see the old version, and later ones wait
       for the command and see the new one.
   * - A CQ doorbell and a completion on one CQ
     - Handled in arrival order, the doorbell first when both arrive in one
       cycle. Exactly one MSI per arm (`Completion queue doorbells and
       events`_).
   * - Requester and responder completions
     - Taken in turn. Their order relative to each other is free, also
       when both sides of a QP share one CQ.
   * - A write of a region table entry in use
     - Each region check and each translation sees the old or the new entry.
       The order is free, and one packet's HEAD check and its placement may
       see different versions. Make an entry invalid and let its traffic
       end before you change it.
   * - A write of a CQ table entry in use
     - Each completion goes to the old or the new ring. The write resets
       the CQ's count, consumer index, arm and overflow flag.
   * - A write of an MSI entry in use
     - Each MSI uses the old or the new address and data. A change of the
       mask bit alone never loses a pending event.
   * - Events on one QP in one context pipeline, in one cycle or in a row
     - Executed in arrival order, each seeing the result of the one before,
       also across a miss, its fill and the replay of its waiting events.
       A send operation is not started while events of its QP wait for a
       fill.
   * - A fill and an earlier write-back of one QP's line
     - The fill's read is issued only after the write-back's write
       response, so it reads the RSP and REQ just written.
   * - Events on one QP in the two context pipelines
     - Free. The receive side and the send side share no dynamic state.
       Error events pass between them in order.
   * - A READ, atomic or completion after a WRITE to the same address
     - The earlier WRITE is seen, by the ticket rule above
   * - A READ and a later WRITE of its QP to the same range
     - The READ may return the WRITE's data, for example in a re-request,
       unless the WRITE's WQE is fenced (`Commit`_)
   * - A READ or atomic after an atomic of the same QP to the same address
     - The atomic's result is seen
   * - A WRITE or SEND after an atomic of its QP on the same bytes
     - The atomic reads the old value and its write lands first, so the
       bytes end with the later request's data. The later packet is placed
       only after the atomic's write response. This holds when the atomic
       ran at ``epsn``. Only packets of the atomic's QP wait for it, and a
       packet of another QP waits only when it arrived behind a waiting one,
       because placement is in order. A packet placed out of order while the atomic is
       held behind a lost packet lands before the atomic runs, so the
       atomic reads its data and writes over it, unless the later WQE is
       fenced (`Commit`_)
   * - A READ and a later atomic of its QP to the same address
     - The READ may return the atomic's result unless the atomic's WQE is
       fenced (`Commit`_)
   * - Two atomics to one address, any QPs
     - Executed one after the other, the second seeing the first's result.
       Which goes first follows PSN order on one QP and is free across QPs.
   * - Placements of two QPs to one address
     - Free
   * - A timer expiry and an ACK on one QP
     - Handled in pipeline order, either way without resending an
       acknowledged packet (`Timeouts`_)
   * - Timer expiries due in one tick
     - Free
   * - Register writes that change MAC, IP or UDP settings during traffic
     - Each frame is checked or built with either the old or the new value
   * - A counter event and CONTROL.CLEAR_COUNTERS in one cycle
     - Free: the event may be lost
   * - READ responses of different requests, and atomic responses
     - Free. Responses of one request leave in offset order.
   * - A miss in a set whose four ways are held by busy QPs
     - Served in bounded time. One of the busy QPs is paused after its
       current packet, its line may be evicted, and it resumes later with
       its line read again.
   * - Frames waiting to be sent
     - ACK, NAK and CNP first, then READ and atomic responses, then
       retransmissions, then new packets. A frame is never interrupted. QPs
       with new packets are served round robin, one packet per turn. A QP
       takes turns once one of its WQEs has been fetched into the
       scheduler's buffer of 256 WQEs, at most 8 a QP.

Register map
============

All registers are 32 bits wide. Access types: RO read only, RW read and
write, WO write only (reads return 0), W1C write 1 to clear, W1 write 1 to
trigger (reads 0). Bits not listed read 0 and ignore writes. Time values
are in ticks (TIMER_TICK).

.. list-table:: Register summary
   :header-rows: 1
   :widths: 16 22 62

   * - Address
     - Name
     - Purpose
   * - 0x0000
     - ID
     - Identification
   * - 0x0004
     - VERSION
     - Version
   * - 0x0008
     - CONTROL
     - Enable, counter clear
   * - 0x000C
     - STATUS
     - Initialization done, DMA error
   * - 0x0010
     - MAC_LO
     - Local MAC address bits 31:0
   * - 0x0014
     - MAC_HI
     - Local MAC address bits 47:32
   * - 0x0018
     - IPV4
     - Local IPv4 address
   * - 0x0020 to 0x002C
     - IPV6_0 to IPV6_3
     - Local IPv6 address, bits 31:0 at 0x0020 to bits 127:96 at 0x002C
   * - 0x0030
     - UDP_PORT
     - UDP destination port of the transport
   * - 0x0040
     - QPC_BASE_LO
     - Context base address bits 31:0
   * - 0x0044
     - QPC_BASE_HI
     - Context base address bits 63:32
   * - 0x0048
     - QP_CMD
     - QP command
   * - 0x004C
     - QP_CMD_STATUS
     - QP command status
   * - 0x0050
     - ACK_COUNT
     - ACK coalescing count
   * - 0x0054
     - ACK_TIME
     - ACK coalescing time
   * - 0x0058
     - CNP_INTERVAL
     - Minimum time between CNPs of one QP
   * - 0x005C
     - TIMER_TICK
     - Cycles per tick
   * - 0x0060
     - RL_CUT
     - Rate cut factor
   * - 0x0064
     - RL_STEP
     - Rate recovery step
   * - 0x0068
     - RL_PERIOD
     - Rate recovery period, log2 of ticks
   * - 0x006C
     - RL_MAX_RATE
     - Rate ceiling
   * - 0x0070
     - RL_BURST
     - Token bucket depth
   * - 0x0074
     - CTX_ERR_QPN
     - QP of the first failed context fill
   * - 0x0078
     - CTX_ERR_STATUS
     - Failed context fill recorded
   * - 0x007C
     - CTX_ERR_VECTOR
     - MSI vector of a failed context fill
   * - 0x0080
     - TBL_SELECT
     - Indirect table select
   * - 0x0084
     - TBL_INDEX
     - Indirect table index
   * - 0x0088
     - TBL_CMD
     - Indirect table command
   * - 0x008C
     - TBL_STATUS
     - Indirect table status
   * - 0x0090 to 0x00AC
     - TBL_DATA0 to TBL_DATA7
     - Indirect table data
   * - 0x0100 to 0x0140
     - RX_DROP_MAC_ERR to RX_DROP_BUF_FULL
     - Receive drop counters, at 0x0100 + 4 times the drop code
   * - 0x0180 to 0x01F8
     - Counters
     - Traffic, cache and error counters
   * - 0x0200 to 0x0210
     - FREE_RSP_BITMAPS to FREE_READ_RSPS
     - Free entries of the pools

Control and status
------------------

.. list-table:: Control and status registers
   :header-rows: 1
   :widths: 16 18 10 8 14 34

   * - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - ID
     - ID
     - 31:0
     - RO
     - 0x47445241
     - "GDRA"
   * - VERSION
     - MAJOR
     - 31:16
     - RO
     - 0x0001
     - Register map version
   * - VERSION
     - MINOR
     - 15:8
     - RO
     - 0x00
     - Register map revision
   * - VERSION
     - TRANSPORT
     - 7:0
     - RO
     - 0x01
     - Transport version sent and accepted
   * - CONTROL
     - ENABLE
     - 0
     - RW
     - 0
     - Receive and send. While 0, ``rx_axis_tready`` is low (a frame in
       progress is finished first) and no new packet or retransmission is
       started. Doorbells, commands, tables and completions still work.
       Clear it only while no QP has packets outstanding, because timers
       keep running.
   * - CONTROL
     - CLEAR_COUNTERS
     - 1
     - W1
     - 0
     - Clears every counter
   * - STATUS
     - INIT_DONE
     - 0
     - RO
     - 0
     - The initialization sweep has ended
   * - STATUS
     - DMA_ERROR
     - 1
     - W1C
     - 0
     - A context fill or write-back, completion entry or MSI write got an
       error response

Addresses and ports
-------------------

.. list-table:: Address registers
   :header-rows: 1
   :widths: 16 18 10 8 14 34

   * - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - MAC_LO
     - MAC
     - 31:0
     - RW
     - 0
     - MAC bits 31:0. Bits 7:0 are the last byte on the wire.
   * - MAC_HI
     - MAC
     - 15:0
     - RW
     - 0
     - MAC bits 47:32. Bits 15:8 are the first byte on the wire.
   * - IPV4
     - ADDR
     - 31:0
     - RW
     - 0
     - Bits 31:24 are the first byte on the wire
   * - IPV6_0 to IPV6_3
     - ADDR
     - 31:0
     - RW
     - 0
     - IPV6_n holds address bits 32n + 31 to 32n. IPV6_3 bits 31:24 are
       the first byte on the wire.
   * - UDP_PORT
     - PORT
     - 15:0
     - RW
     - 0x4744
     - UDP destination port sent and accepted
   * - QPC_BASE_LO
     - BASE
     - 31:8
     - RW
     - 0
     - Context base bits 31:8. Bits 7:0 read 0.
   * - QPC_BASE_HI
     - BASE
     - 31:0
     - RW
     - 0
     - Context base bits 63:32

Write QPC_BASE before any QP is used. Lines written back after a change go
to the new base.

QP commands
-----------

.. list-table:: QP command registers
   :header-rows: 1
   :widths: 16 18 10 8 14 34

   * - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - QP_CMD
     - QPN
     - 15:0
     - WO
     - 0
     - QP the command applies to
   * - QP_CMD
     - CMD
     - 17:16
     - WO
     - 0
     - 0 LOAD, 1 MODIFY, 2 DESTROY. The write starts the command.
   * - QP_CMD_STATUS
     - BUSY
     - 0
     - RO
     - 0
     - A command is running
   * - QP_CMD_STATUS
     - ERROR
     - 1
     - RO
     - 0
     - The last command got a DMA error response
   * - CTX_ERR_QPN
     - QPN
     - 15:0
     - RO
     - 0
     - QP whose fill set CTX_ERR_STATUS.VALID
   * - CTX_ERR_STATUS
     - VALID
     - 0
     - W1C
     - 0
     - A context fill got an error response and its line is failed
       (`Context errors`_)
   * - CTX_ERR_STATUS
     - MORE
     - 1
     - RO
     - 0
     - Another fill failed while VALID was set. Cleared with VALID.
   * - CTX_ERR_VECTOR
     - VECTOR
     - 7:0
     - RW
     - 0
     - MSI vector raised when VALID goes from 0 to 1
   * - CTX_ERR_VECTOR
     - ENABLE
     - 8
     - RW
     - 0
     - Raise the vector

Clearing VALID does not clear the failed lines. Read CTX_ERR_QPN before
you clear VALID, because a fill that fails in the same cycle as the clear
sets VALID again with its own QP.

Protocol timing and rate limiting
---------------------------------

.. list-table:: Protocol registers
   :header-rows: 1
   :widths: 16 18 10 8 14 34

   * - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - ACK_COUNT
     - COUNT
     - 7:0
     - RW
     - 8
     - Committed packets per coalesced ACK. 0 acts as 1.
   * - ACK_TIME
     - TIME
     - 15:0
     - RW
     - 2
     - Longest delay of a coalesced ACK. 0 acts as 1.
   * - CNP_INTERVAL
     - TIME
     - 15:0
     - RW
     - 50
     - Minimum time between two CNPs of one QP
   * - TIMER_TICK
     - CYCLES
     - 15:0
     - RW
     - 533
     - Cycles per tick. 0 acts as 1. The tick count starts at 0 after
       reset and wraps at 2^32.
   * - RL_CUT
     - FACTOR
     - 7:0
     - RW
     - 128
     - A CNP multiplies the rate by FACTOR / 256
   * - RL_STEP
     - STEP
     - 31:0
     - RW
     - 512
     - Rate increase per recovery period, bytes a tick
   * - RL_PERIOD
     - LOG2
     - 4:0
     - RW
     - 6
     - Recovery period is 2^LOG2 ticks
   * - RL_MAX_RATE
     - RATE
     - 31:0
     - RW
     - 25000
     - Rate of an unlimited QP and ceiling of recovery, bytes a tick
   * - RL_BURST
     - BYTES
     - 31:0
     - RW
     - 16384
     - Token bucket depth

The reset values of the rate limiter assume the reset tick of 533 cycles
(about 1 us), at which 25,000 bytes a tick is 200 Gb/s.

Indirect tables
---------------

The region table, the CQ table and the MSI vector table are reached through
TBL_SELECT, TBL_INDEX, TBL_CMD and the data words. To write an entry, write
the data words, TBL_SELECT and TBL_INDEX, then TBL_CMD with 2. To read one,
write TBL_SELECT and TBL_INDEX, then TBL_CMD with 1, wait until
TBL_STATUS.BUSY is 0 and read the data words. A command that names a
missing table or an index beyond the table does nothing and sets
TBL_STATUS.ERROR. A command written while BUSY is ignored. A read command
overwrites every data word, and words a table does not use read 0.

.. list-table:: Indirect access registers
   :header-rows: 1
   :widths: 16 18 10 8 14 34

   * - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - TBL_SELECT
     - TABLE
     - 1:0
     - RW
     - 0
     - 0 region table, 1 CQ table, 2 MSI vector table
   * - TBL_INDEX
     - INDEX
     - 9:0
     - RW
     - 0
     - Entry, 0 to 1,023 for regions and 0 to 255 for the others
   * - TBL_CMD
     - CMD
     - 1:0
     - WO
     - 0
     - 1 read, 2 write. 0 and 3 are ignored.
   * - TBL_STATUS
     - BUSY
     - 0
     - RO
     - 0
     - A command is running
   * - TBL_STATUS
     - ERROR
     - 1
     - RO
     - 0
     - The last command named a missing table or index
   * - TBL_DATA0 to TBL_DATA7
     - DATA
     - 31:0
     - RW
     - 0
     - Entry words, laid out per table below

.. list-table:: Region table entry words
   :header-rows: 1
   :widths: 18 16 66

   * - Word
     - Bits
     - Field
   * - TBL_DATA0
     - 0
     - ``valid``
   * - TBL_DATA0
     - 1
     - ``local_write``
   * - TBL_DATA0
     - 2
     - ``remote_write``
   * - TBL_DATA0
     - 3
     - ``remote_read``
   * - TBL_DATA0
     - 4
     - ``remote_atomic``
   * - TBL_DATA0
     - 5
     - ``page_2m``
   * - TBL_DATA0
     - 31:16
     - ``pd``
   * - TBL_DATA1
     - 31:10
     - ``key_tag`` (key bits 31:10 in place)
   * - TBL_DATA2, TBL_DATA3
     - 31:0
     - ``base`` bits 31:0, 63:32
   * - TBL_DATA4, TBL_DATA5
     - 31:0
     - ``length`` bits 31:0, 63:32
   * - TBL_DATA6, TBL_DATA7
     - 31:0
     - ``pt_base`` bits 31:0, 63:32

.. list-table:: CQ table entry words
   :header-rows: 1
   :widths: 18 16 14 52

   * - Word
     - Bits
     - Access
     - Field
   * - TBL_DATA0
     - 0
     - RW
     - ``valid``: the CQ is in use. Completions for a CQ that is not valid
       are dropped and counted in CQ_OVERFLOWS.
   * - TBL_DATA0
     - 11:8
     - RW
     - ``log_size``: the ring holds 2^log_size entries, 1 to 15
   * - TBL_DATA0
     - 23:16
     - RW
     - ``vector``: the MSI vector raised
   * - TBL_DATA1
     - 31:6
     - RW
     - Ring base bits 31:6. Bits 5:0 are 0.
   * - TBL_DATA2
     - 31:0
     - RW
     - Ring base bits 63:32
   * - TBL_DATA3
     - 15:0
     - RO
     - Entries written, modulo 2^16
   * - TBL_DATA3
     - 16
     - RO
     - Armed
   * - TBL_DATA3
     - 17
     - RO
     - Overflow flag
   * - TBL_DATA4
     - 15:0
     - RO
     - Consumer index

Writing a CQ entry sets its configuration and clears the entries written,
the consumer index, the arm and the overflow flag.

.. list-table:: MSI vector table entry words
   :header-rows: 1
   :widths: 18 16 14 52

   * - Word
     - Bits
     - Access
     - Field
   * - TBL_DATA0
     - 31:2
     - RW
     - Address bits 31:2. Bits 1:0 are 0.
   * - TBL_DATA1
     - 31:0
     - RW
     - Address bits 63:32
   * - TBL_DATA2
     - 31:0
     - RW
     - Data
   * - TBL_DATA3
     - 0
     - RW
     - Mask
   * - TBL_DATA3
     - 1
     - RO
     - Pending

Counters
--------

Every counter is read only, counts modulo 2^32 and is cleared by reset and
by CONTROL.CLEAR_COUNTERS. A read returns the events raised up to the
cycle before its read address is accepted. The byte counters have 64 bits: a read of the
``_LO`` word captures the ``_HI`` word, which the next read of ``_HI``
returns.

.. list-table:: Receive drop counters
   :header-rows: 1
   :widths: 16 30 54

   * - Address
     - Name
     - Counts
   * - 0x0100
     - RX_DROP_MAC_ERR
     - Frames dropped for reason 0
   * - 0x0104
     - RX_DROP_RUNT
     - Reason 1
   * - 0x0108
     - RX_DROP_ETHERTYPE
     - Reason 2
   * - 0x010C
     - RX_DROP_DST_MAC
     - Reason 3
   * - 0x0110
     - RX_DROP_DST_IP
     - Reason 4
   * - 0x0114
     - RX_DROP_IPV4_HDR
     - Reason 5
   * - 0x0118
     - RX_DROP_IPV4_CSUM
     - Reason 6
   * - 0x011C
     - RX_DROP_IPV4_FRAG
     - Reason 7
   * - 0x0120
     - RX_DROP_IPV6_NEXT
     - Reason 8
   * - 0x0124
     - RX_DROP_UDP_PORT
     - Reason 9
   * - 0x0128
     - RX_DROP_LENGTH
     - Reason 10
   * - 0x012C
     - RX_DROP_VERSION
     - Reason 11
   * - 0x0130
     - RX_DROP_OPCODE
     - Reason 12
   * - 0x0134
     - RX_DROP_HDR_CSUM
     - Reason 13
   * - 0x0138
     - RX_DROP_CRC
     - Reason 14
   * - 0x013C
     - RX_DROP_QPN_RANGE
     - Reason 15
   * - 0x0140
     - RX_DROP_BUF_FULL
     - Reason 16

.. list-table:: Traffic, cache and error counters
   :header-rows: 1
   :widths: 16 30 54

   * - Address
     - Name
     - Counts
   * - 0x0180
     - RX_PACKETS
     - Frames received with no drop reason
   * - 0x0184, 0x0188
     - RX_BYTES_LO, RX_BYTES_HI
     - Bytes of those frames, header to trailer
   * - 0x018C
     - TX_PACKETS
     - Frames sent
   * - 0x0190, 0x0194
     - TX_BYTES_LO, TX_BYTES_HI
     - Bytes of those frames
   * - 0x0198
     - ACK_TX
     - ACK-opcode frames sent with syndrome ACK
   * - 0x019C
     - NAK_TX
     - ACK-opcode frames sent with a NAK syndrome
   * - 0x01A0
     - CNP_TX
     - CNPs sent
   * - 0x01A4
     - ACK_RX
     - ACK-opcode frames received (in RX_PACKETS) with syndrome ACK
   * - 0x01A8
     - NAK_RX
     - ACK-opcode frames received with a NAK syndrome
   * - 0x01AC
     - CNP_RX
     - CNPs received
   * - 0x01B0
     - RETX_PACKETS
     - Retransmitted request frames sent, READ re-requests included
   * - 0x01B4
     - TIMEOUTS
     - Retransmission timeouts, including those that reach the retry limit
   * - 0x01B8
     - CACHE_HITS
     - Operations entering a context pipeline from the receive path or a
       client that find their line cached
   * - 0x01BC
     - CACHE_MISSES
     - Such operations that do not, whether they start a fill or join a
       pending list
   * - 0x01C0
     - CACHE_EVICTIONS
     - Lines removed to make room for another
   * - 0x01C4
     - CACHE_WRITEBACKS
     - Line write-backs, for evictions and DESTROY
   * - 0x01C8
     - CACHE_DROP_POOL
     - Received packets dropped because the pending pool could not give
       them their entries and still keep three of its 256 free: a HEAD
       that needs an entry for itself and one for its TAIL, a packet of
       up to three beats, or an ACK, NAK, CNP or response.
       Doorbells, timer expiries and other internal operations wait
       instead.
   * - 0x01CC
     - CACHE_DROP_MISS
     - Packets dropped at HEAD because they missed and a miss entry
       would have left fewer than three of the 16 free, or because they
       missed in a set of four failed lines, and operations that waited
       for a fill that failed (`Context errors`_)
   * - 0x01D0
     - RX_DROP_WINDOW
     - Requests outside the window
   * - 0x01D4
     - RX_DUPLICATES
     - Duplicate requests
   * - 0x01D8
     - RX_DROP_QP_STATE
     - Packets for a QP not READY or in error, at either side
   * - 0x01DC
     - RX_DROP_NO_BITMAP
     - Out-of-order requests dropped with no bitmap to hold them
   * - 0x01E0
     - RX_DROP_RESOURCE
     - Requests dropped for lack of a pooled resource, with a selective NAK
       or, for a duplicate READ, without one
   * - 0x01E4
     - RX_DROP_RNR
     - Requests dropped with a receiver-not-ready NAK
   * - 0x01E8
     - RX_ACCESS_ERRORS
     - Requests answered with an access or invalid-request NAK
   * - 0x01EC
     - RX_STALE
     - ACKs and responses dropped by the requester as stale, duplicate or
       invalid
   * - 0x01F0
     - CQ_OVERFLOWS
     - Completion entries dropped for a full or invalid CQ
   * - 0x01F4
     - QP_ERRORS
     - QPs moved to error
   * - 0x01F8
     - RETX_FALLBACKS
     - Go-backs started because the requester's bitmap pool was empty

Every packet dropped after the parser is counted once, at its HEAD. The
cache counters depend on timing, and a model can check only their sums.

Pool levels
-----------

These registers return the number of free entries in each pooled resource.
The value is in bits 15:0 and the other bits read 0. A read returns the
level of one or two cycles after its read address is accepted, and writes
are ignored. Once every QP is idle and every message has completed, each
register reads its pool size, so you can use them to check that nothing
was leaked. The same holds once every QP has been moved to RESET by
MODIFY, or moved out of READY by MODIFY and then destroyed, whatever it held
at the command. A bitmap, record or entry is counted free within 64 cycles
after the command completes. A QP destroyed in READY keeps its entries
(`Queue pair states and commands`_).

.. list-table:: Pool level registers
   :header-rows: 1
   :widths: 16 24 12 48

   * - Address
     - Name
     - Pool size
     - Free entries of
   * - 0x0200
     - FREE_RSP_BITMAPS
     - 256
     - Out-of-order bitmaps of the responder
   * - 0x0204
     - FREE_REQ_BITMAPS
     - 256
     - Retransmission bitmaps of the requester
   * - 0x0208
     - FREE_MSG_ENDS
     - 256
     - Message-end records
   * - 0x020C
     - FREE_RECV_WQES
     - 64
     - Receive WQE buffer entries
   * - 0x0210
     - FREE_READ_RSPS
     - 32
     - READ response entries

Limits
======

These limits are the specification's own.

.. list-table:: Limits
   :header-rows: 1
   :widths: 60 40

   * - Quantity
     - Limit
   * - QPs
     - 65,536
   * - Context cache
     - 1,024 lines, 4 ways, 256 sets
   * - Miss entries, pending-list entries
     - 16, 256
   * - Window, in PSNs
     - 256
   * - Out-of-order bitmaps (responder), retransmission bitmaps (requester)
     - 256 each
   * - MTU
     - 1,024, 2,048 or 4,096 bytes
   * - Message length
     - 2^32 - 1 bytes
   * - Inline payload
     - 32 bytes
   * - READ request
     - 256 MTUs
   * - Send and receive queue, CQ
     - 2^15 entries
   * - Receive WQEs prefetched
     - 4 per QP, 64 in all
   * - Message-end records
     - 256, 8 per QP for out-of-order messages
   * - READ responses in flight at the responder
     - 32
   * - READ and atomic requests held ahead of ``epsn``
     - 8 per QP
   * - Atomic replay records
     - 4 per QP, in its context line
   * - Outstanding READ and atomic requests at the requester
     - 64
   * - Timer entries
     - 4,096
   * - Regions, translation cache entries
     - 1,024, 512
   * - Page-table reads in flight
     - 8
   * - CQs, MSI vectors
     - 256, 256
   * - Receive and transmit buffers
     - 1,024 cells of 64 bytes each
   * - DMA reads, writes outstanding
     - 64, 32
   * - Frame length
     - 62 to 4,202 bytes

Not built in this version
=========================

The operations and features below are specified in this document but not
performed by this version of the engine. The table gives what the engine
does instead when it is asked for them, so that you can tell a test of the
specification from a test of this version.

.. list-table:: Features not built
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Behaviour of this version
   * - ``msn`` in RSP
     - Not updated. It keeps the value you wrote. Completed receive
       messages can be counted from their completion entries.
   * - Inline SEND
     - The payload of an inline WQE covers ``imm`` and ``ssn``, so an
       inline SEND carries payload bytes 4 to 7 as its ``ssn``. Post SENDs
       without ``inline_data``.

Known issues
============

.. list-table:: Known issues
   :header-rows: 1
   :widths: 30 70

   * - Issue
     - Reason
   * - Out-of-order bitmap of a reloaded QP
     - A QP whose line you write again in host memory and load while the
       cache does not hold it loses the bitmaps, records and entries its
       old line named. Move the QP to RESET by MODIFY before you write its
       line again, or out of READY by MODIFY and then destroy it.
   * - Requests of a destroyed QP
     - A READ or atomic request keeps its entry in the requester's
       outstanding-request table until its WQE's completion entry is
       written, or until an operation of the QP finds it in RESET or in
       error. A QP destroyed before then leaves its entries taken for good.
       Let the QP drain, or move it to RESET or ERROR and let it take a
       packet or a timer expiry, before you destroy it.
   * - Receive WQE reads in flight at a DESTROY
     - A receive WQE read still in flight when its QP is destroyed returns
       after the DESTROY and reads the line into the cache again, where it
       is found stale and its entry is freed. Until then FREE_RECV_WQES
       reads it taken, and the line stays cached until it is evicted.
   * - Commands in a set of failed lines
     - A MODIFY or DESTROY of a QP that is not cached, issued while every
       way of its cache set holds a failed line, reads no line and returns
       nothing. After a MODIFY to RESET the entries that the line names come
       back at the QP's next operation, and after a DESTROY they are lost
       when you write the line again. Issue MODIFY or DESTROY for the failed
       lines first.
   * - Timer entries and requests of a failed line
     - In this version a timer expiry on a failed line frees its entry, and
       the first operation of the QP on the failed line frees its READ and
       atomic requests, as for a QP in RESET. After a MODIFY brings the line
       back, the QP has no timer of its own and a READ that was open
       completes without its missing responses or never completes.
   * - Pool entries of a failed line
     - The receive WQE buffer entries and the out-of-order and
       retransmission bitmaps that a QP held when its line was last written
       back stay taken while its line is failed, because their handles are
       in the RSP and REQ that could not be read. A MODIFY that reads the
       line without error returns them to the QP. After a DESTROY of the
       failed line they are lost for good.
   * - Receive WQE reads at a failed fill
     - A receive WQE read still in flight when the QP's line is written
       back returns to the failed line, and its buffer entry is freed. The
       RSP in host memory still counts that WQE as read, so after a MODIFY
       that reads the line without RSP being written again the QP waits for
       it for good. Write the whole line again, as `Context errors`_
       describes, before you issue MODIFY.
   * - Translation failure ahead of ``epsn``
     - A packet ahead of ``epsn`` whose translation fails in placement (for
       example in a page whose page-table entry is not valid) moves its QP to
       error at once. A request before it that was lost on the link is then
       never placed, and the requester completes its WQE with status 3
       instead of OK. Placement writes nothing of the QP from the failed
       packet on, so the requests before it could not be placed even if the
       failure waited for ``epsn``.
   * - Features not built
     - The operations and features of `Not built in this version`_ are
       missing.
   * - Rules not checked at the ports
     - The unit testbenches and the protocol models check parts of this
       document. Which top-level tests have run against the RTL, and what
       they gave, is stated in *Geldrop-RDMA Verification*.

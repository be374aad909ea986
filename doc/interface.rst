Andesite-PPU interface specification
====================================

Andesite-PPU parses the first 256 bytes of every packet of one 400 GbE port
group into a 4,096-bit packet header vector (PHV), hands the PHV to the
match-action pipeline, and rebuilds each packet from the returned PHV and the
buffered packet. This note defines everything seen at the ports and registers.
A reference model and the tests are written from it alone.

Conventions
-----------

- One clock ``clk`` and one synchronous reset ``rst_n`` drive the whole
  block, the register port included.
- Bytes are numbered in wire order. Byte ``b`` of a segment, window, lookahead,
  PHV or header region sits at bits ``8b+7:8b`` of its vector, and segment
  ``s`` of a bus sits at bits ``512s+511:512s``.
- Multi-byte fields of packets and PHV containers are big-endian: the byte at
  the lower address is the more significant.
- Per-segment vectors are indexed by segment, for example ``rx_bytes[7s+6:7s]``.
- A packed field list gives the least significant field first.
- "Sum" means the 16-bit ones' complement sum. A sum of 16-bit words is the
  integer sum ``T`` of the words folded to 16 bits. It is ``0x0000`` when
  ``T`` is zero and ``((T - 1) mod 65535) + 1`` otherwise, so it never
  depends on the order of addition. ``~x`` is the 16-bit complement.

Ports
-----

Clock, reset, timestamp and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

========= ===== ====== ==============================================
Port      Width Dir    Description
========= ===== ====== ==============================================
clk       1     in     Clock, 333 MHz
rst_n     1     in     Synchronous reset, active low
ts        64    in     Time, free running, in units of 2^-16 ns
irq       1     out    Level interrupt (see Registers)
========= ===== ====== ==============================================

Receive bus (MAC client, no backpressure)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

============ ===== === ==================================================
Port         Width Dir Description
============ ===== === ==================================================
rx_valid     4     in  Segment carries data
rx_sop       4     in  First segment of a packet
rx_eop       4     in  Last segment of a packet
rx_bytes     4x7   in  Valid bytes in the EOP segment, 1 to 64
rx_err       4     in  At EOP, the MAC found the frame bad (FCS or PHY error)
rx_port      4x8   in  Source port, at SOP
rx_ts        4x64  in  Receive time of the frame, at SOP, units of 2^-16 ns
rx_data      2048  in  Four 64-byte segments
============ ===== === ==================================================

``ts`` and ``rx_ts`` count time in units of 2^-16 ns, the unit of the PTP
correctionField, and every difference of times is taken modulo 2^64, so a
wrap costs nothing. ``rx_ts`` is read only with ``rx_sop`` and gives each
frame its own receive time, also when several frames start in one beat. A
MAC without per-frame stamps drives ``ts`` on every segment of ``rx_ts``,
which gives the behaviour of release 1.1, where the metadata took ``ts`` of
the SOP beat.

Frames on the bus carry no FCS. The MAC client bus obeys these rules:

- A packet is the run of valid segments from its SOP segment to its EOP
  segment, which can be the same segment. Every segment other than the EOP
  segment holds 64 bytes, so ``rx_bytes`` is read at EOP only.
- Segments are taken in order, segment 0 to 3 of a beat and then the next
  beat. A packet that does not end in a beat occupies every segment from its
  first segment in that beat through segment 3, and continues at segment 0 of
  the next beat whose segment 0 is valid.
- Beats with no valid segment (idle beats) can appear anywhere, inside a
  packet too. A cut-through MAC produces them because the wire brings 150
  bytes a cycle and a beat holds 256.
- Up to four packets can start in one beat.

A bus that breaks these rules in any other way than the three faults below
has no defined outcome.

======================================================= ======================================== ==================
Fault                                                   Outcome                                  Counter
======================================================= ======================================== ==================
Valid segment with neither SOP nor EOP outside a packet Ignored. Written to the packet buffer    ``BUS_IDLE_DATA``
                                                        with valid low.
SOP inside an open packet                               The SOP is taken as a data segment of    ``BUS_SOP_OPEN``
                                                        the open packet, so the two packets
                                                        merge. Its SOP flag and port are dropped
                                                        on the packet buffer port.
EOP outside a packet (without SOP)                      Ignored. Written to the packet buffer    ``BUS_EOP_IDLE``
                                                        with valid low.
======================================================= ======================================== ==================

From the end of reset until the first SOP, segments without SOP are ignored
and not counted, so a packet cut by reset leaves no trace.

Packet buffer write port
~~~~~~~~~~~~~~~~~~~~~~~~

============ ===== === ==================================================
Port         Width Dir Description
============ ===== === ==================================================
pbw_valid    4     out Segment valid
pbw_sop      4     out First segment
pbw_eop      4     out Last segment
pbw_bytes    4x7   out Valid bytes at EOP
pbw_err      4     out Receive error at EOP, as received
pbw_id       4x16  out Packet ID, at SOP
pbw_discard  4     out At EOP, the packet has no PHV and must be dropped
pbw_data     2048  out Segment data, as received
============ ===== === ==================================================

The port repeats every receive beat after a fixed delay of four cycles. Fields
are unchanged, except that ignored fault segments have ``pbw_valid`` low, a
merged SOP has ``pbw_sop`` low, and the ID and discard flag are added. The
packet buffer is outside the block. It stores packets, drops every packet
whose EOP carries ``pbw_discard``, and serves the read port below.

Packet IDs and the header queue
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each accepted SOP takes the next 16-bit packet ID. The first packet after
reset gets ID 0, and IDs wrap from 0xFFFF to 0. The header window of a packet
of ``L`` bytes is its first ``min(L, 256)`` bytes, zero filled to 256, with
window length ``wlen = min(L, 256)`` and truncation flag ``trunc = (L > 256)``.
The window is complete when its last byte or the packet's EOP arrives, which
is in the SOP beat or in the next beat that carries a segment of the packet.

Complete windows enter a 16-window header queue in packet order. A window that
finds the queue full is discarded. Its packet gets no PHV, its EOP is marked
``pbw_discard`` (also when the EOP comes many beats later), and
``HQ_OVERFLOW`` counts it. Its ID is never reused, so the PHV stream and the
packet buffer stream both skip it. At line rate, with packets of at least
60 bus bytes, the queue never overflows.

Every cycle the dispatcher moves the oldest window into lane 0 and the next
one into lane 1. When the register port asks for a maintenance slot, the
dispatcher gives both lanes an empty cycle that carries the slot instead.

Line rate is defined by a deficit meter at 150 wire bytes a cycle (400 Gb/s).
A packet of ``L`` bus bytes has a wire length of ``L + 24`` bytes
(preamble, FCS, gap). It may start when the balance is at least zero, its
whole wire length is debited at its start, and the credit is capped at
``4 x 84`` bytes.

PHV output (no backpressure)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

============ ======== === ==============================================
Port         Width    Dir Description
============ ======== === ==============================================
phv_valid    2        out Slot valid, ``phv_valid[1]`` only with ``[0]``
phv_data     2x4096   out PHV containers, slot ``k`` at bits ``4096k+4095:4096k``
phv_meta     2x363    out Metadata, slot ``k`` at bits ``363k+362:363k``
============ ======== === ==============================================

Slot 0 is older than slot 1. PHVs leave in packet ID order, one for every
packet that was not discarded by the header queue.

PHV return (valid/ready)
~~~~~~~~~~~~~~~~~~~~~~~~

============ ======== === ==============================================
Port         Width    Dir Description
============ ======== === ==============================================
rtn_valid    2        in  Slot valid, ``rtn_valid[1]`` only with ``[0]``
rtn_ready    1        out Both slots are taken when ``rtn_ready`` and ``rtn_valid[0]``
rtn_data     2x4096   in  PHV containers
rtn_meta     2x363    in  Metadata
============ ======== === ==============================================

Returns come back in packet order, at most two a cycle. Slot 0 is older.
Each PHV comes back as a group of ``copies + 1`` consecutive returns, one for
each copy the match-action pipeline sends (see Multicast copies), so a
unicast packet returns once. Signals must hold while ``rtn_valid[0]`` is
high and ``rtn_ready`` is low. Returns that break the order are handled as
under Pairing and resynchronisation.

Packet buffer read port (valid/ready)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

============ ======== === ==============================================
Port         Width    Dir Description
============ ======== === ==============================================
pbr_valid    6        in  Segment valid
pbr_sop      6        in  First segment
pbr_eop      6        in  Last segment
pbr_bytes    6x7      in  Valid bytes at EOP
pbr_err      6        in  Receive error at EOP, as written
pbr_id       6x16     in  Packet ID at SOP
pbr_data     3072     in  Six 64-byte segments
pbr_last     6        in  At SOP, this offer is the packet's last
pbr_ready    1        out The whole beat is taken when ``pbr_ready`` and any ``pbr_valid``
============ ======== === ==============================================

The buffer offers the packets it kept, whole, when the command port below
asks for them, in the segment format of the receive bus with two changes.
The valid segments of a beat are always segments 0 to ``n-1``, and a packet
can continue from the last valid segment of a beat to segment 0 of the
next. A beat holds while it is not taken. One packet can be offered several
times, once for each copy, and ``pbr_last`` marks the SOP segment of its
last offer.

Packet buffer commands (no backpressure)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

============ ======== === ==============================================
Port         Width    Dir Description
============ ======== === ==============================================
pbc_valid    2        out Command valid, ``pbc_valid[1]`` only with ``[0]``
pbc_op       2        out 0 read, 1 release, slot ``k`` at bit ``k``
pbc_id       2x16     out Packet ID, slot ``k`` at bits ``16k+15:16k``
pbc_copies   2x4      out Read: offers less one. Release: 0
============ ======== === ==============================================

Up to two commands leave in a cycle, and the buffer must carry out slot 0
before slot 1. The deparser sends a read command for each packet whose
first return it accepts, in the cycle after that return is accepted, and a
release command when a forced switch end takes effect (see Multicast
copies). Release 1.5's buffer offered every kept packet on its own, and
this command-driven buffer replaces it.

The buffer holds its kept packets in write order, which is ID order. A
packet whose EOP carries ``pbw_discard`` is never held. The buffer judges
commands one at a time, in order, each against its oldest held packet ``O``
that no earlier command has named, with ``d = (command ID - O ID) mod
2^16``:

- A read with ``d = 0`` names ``O``. The buffer offers it ``pbc_copies + 1``
  times back to back, whole each time, with ``pbr_last`` on the last offer
  only, and frees it after that offer.
- A read with ``1 <= d < 2^15`` finds ``O`` unnamed, because its returns
  were lost. The buffer offers ``O`` once with ``pbr_last``, frees it and
  judges the same command again against the next packet.
- A read with ``d >= 2^15`` names a packet that is already gone, and the
  buffer ignores it.
- A release naming ``X`` offers once with ``pbr_last``, in turn, every
  unnamed packet ``O`` with ``(X - O ID) mod 2^16 < 2^15``, and stops at the
  first packet past ``X``.

A packet whose EOP has not been written yet is judged when its EOP arrives.
Offers leave in the order the commands produced them. A packet's offers
start no earlier than the cycle after the later of its EOP on the write
port and the command that produced them. The latency and throughput rules
below assume that the buffer offers each packet from that cycle on, in full
read beats and without holding a beat back, with its offers back to back.

Egress bus (valid/ready)
~~~~~~~~~~~~~~~~~~~~~~~~

============ ======== === ==============================================
Port         Width    Dir Description
============ ======== === ==============================================
tx_valid     4        out Segment valid, always segments 0 to ``n-1``
tx_sop       4        out First segment
tx_eop       4        out Last segment
tx_bytes     4x7      out Valid bytes at EOP
tx_err       4        out At EOP, the MAC must send the frame with a bad FCS
tx_port      4x8      out Egress port, at SOP
tx_data      2048     out Four 64-byte segments
tx_ready     1        in  The beat is taken when ``tx_ready`` and any ``tx_valid``
============ ======== === ==============================================

A beat holds while it is not taken. Up to four packets start in one beat.
Packets leave in ID order, and the copies of one packet in return order. ``tx_err`` repeats ``pbr_err`` of the packet's
buffer EOP, so a frame received bad is never sent with a good FCS.

AXI4-Lite register port
~~~~~~~~~~~~~~~~~~~~~~~

The port has the usual AXI4-Lite signals with a 16-bit byte address and 32-bit
data: ``s_axi_awvalid``, ``s_axi_awready``, ``s_axi_awaddr``,
``s_axi_awprot``, ``s_axi_wvalid``, ``s_axi_wready``, ``s_axi_wdata``,
``s_axi_wstrb``, ``s_axi_bvalid``, ``s_axi_bready``, ``s_axi_bresp``,
``s_axi_arvalid``, ``s_axi_arready``, ``s_axi_araddr``, ``s_axi_arprot``,
``s_axi_rvalid``, ``s_axi_rready``, ``s_axi_rdata`` and ``s_axi_rresp``.
Protection bits and address bits 1:0 are ignored. One write and one read can be in progress at
once, so a write is accepted only after the previous write response has
been taken. Address and data may arrive in either order. ``bresp`` and
``rresp`` are OKAY (0) or SLVERR (2). Bytes with their strobe low are left
unchanged in storage registers and read as zero by command registers.

PHV format
----------

Containers
~~~~~~~~~~

The 512-byte PHV holds 16 slices of 32 bytes. PHV byte ``a`` is byte
``a mod 32`` of slice ``a / 32``. Each slice holds, in byte order, four 8-bit
containers (bytes 0 to 3), six 16-bit containers (bytes 4 to 15) and four
32-bit containers (bytes 16 to 31), so the PHV holds 64, 96 and 64 of them.
Parsing and deparsing address bytes, so a container is only a naming of
bytes. Bytes that no stage writes are zero.

Metadata
~~~~~~~~

========== ========= ==============================================================
Field      Bits      Description
========== ========= ==============================================================
id         15:0      Packet ID
port       23:16     Source port
ts         87:24     Receive time, ``rx_ts`` of the SOP segment
wlen       96:88     Window length, 1 to 256
trunc      97        Packet longer than 256 bytes
err_code   100:98    First parse error in stage order (table below), 0 for none
err_flags  105:101   Every error seen, bit ``n-1`` for code ``n``
stop_stage 109:106   Stage that accepted or stopped, ``STAGES`` (12 in the full build)
                     when the parse ran past the last built stage
hv         173:110   Header-valid bits, editable
hv_parse   237:174   Header-valid bits as parsed, read only
pay_off    246:238   Payload offset ``H``, 0 to 256
csum       346:247   Checksum state (below)
egr_port   354:347   Egress port, 0 from the parser, set by match-action
drop       355       Drop, 0 from the parser, set by match-action
bank       356       Configuration bank that parsed the packet, read only
ptp        357       PTP correction update, 0 from the parser, set by match-action
int_md     358       INT time fields, 0 from the parser, set by match-action
copies     362:359   Copies of the packet less one, 0 from the parser, set by match-action
========== ========= ==============================================================

Release 1.5 added ``int_md``, which moved the metadata from 358 to 359 bits a
slot. Release 1.6 added ``copies``, which moved it to 363 bits. Every other
field keeps its bits.

The ``csum`` field holds, from its least significant bit:

============== ======= ==========================================================
Field          Bits    Description
============== ======= ==========================================================
l4len[0]       15:0    Outer L4 body length
l4len[1]       31:16   Inner L4 body length
valid[3:0]     35:32   Role ``r`` has a parse-time value
sum[0]         51:36   Outer IPv4 residue
sum[1]         67:52   Inner IPv4 residue
sum[2]         83:68   Outer L4 body sum
sum[3]         99:84   Inner L4 body sum
============== ======= ==========================================================

Fields of a role that no header started are zero.

On return the deparser reads ``id``, ``ts``, ``hv``, ``hv_parse``,
``pay_off``, ``csum``, ``egr_port``, ``drop``, ``bank``, ``ptp``, ``int_md``
and ``copies``. A return must give back ``id``, ``ts``, ``hv_parse``,
``pay_off``, ``csum`` and ``bank`` unchanged, and every return of a group
must carry the same ``copies``.

Parse graph
-----------

A packet is parsed by up to 12 stages. Each stage holds 32 entries, and each
entry has a TCAM word, a short action and a wide action. A start entry gives
the state and key control of stage 0. Stack limits bound the VLAN and MPLS
stacks. The block holds all of these twice, once in each configuration bank,
and a packet uses only the bank it was given at lane entry (see
Configuration banks).

Entry formats
~~~~~~~~~~~~~

TCAM word (81 bits plus parity):

========== ======= =====================================================
Field      Bits    Description
========== ======= =====================================================
value      39:0    ``{state[7:0], key[31:0]}``, key in bits 31:0
mask       79:40   1 compares the bit, 0 ignores it
valid      80      Entry takes part in the match
========== ======= =====================================================

Short action (32 bits plus parity):

========== ======= =====================================================
Field      Bits    Description
========== ======= =====================================================
len_mode   1:0     0 fixed, 1 field x 1, 2 field x 4, 3 field x 8
len_const  10:2    Constant added to the length, 0 to 511
round4     11      Round the length up to a multiple of 4
next_state 19:12   State of the next stage
accept     20      The parse ends after this header
stack_op   22:21   0 none, 1 push VLAN, 2 push MPLS
mark_en    23      Set the payload mark, if none is set yet
mark_const 31:24   Mark at the current offset plus this constant
========== ======= =====================================================

Key control (261 bits), held in the wide action of the entry that leads into
a state and in the start entry:

========== ======== =====================================================
Field      Bits     Description
========== ======== =====================================================
byte_sel   47:0     Eight 6-bit lookahead byte indices, index ``k`` at ``6k+5:6k``
byte_use   55:48    Byte ``k`` takes part in the key, otherwise it is zero
ibfly      247:56   Inverse butterfly control, 192 bits
len_byte   253:248  Lookahead byte that holds the length field
len_shift  256:254  Right shift of that byte
len_width  260:257  Field width in bits, 0 to 8
========== ======== =====================================================

Wide action (708 bits plus parity):

============ ======== =====================================================
Field        Bits     Description
============ ======== =====================================================
next_kctl    260:0    Key control of the next stage
benes        612:261  Extraction Benes control, 352 bits
slice        616:613  Destination PHV slice
byte_mask    648:617  Slice bytes written, at most 16 set
stack_sel    650:649  0 none, 1 VLAN counter, 2 MPLS counter offsets the element
stack_stride 654:651  Bytes per stack element
const_mask   658:655  Constant byte ``k`` replaces slice byte ``(const_pos + k) mod 32``
const_pos    663:659  First slice byte of the constants
const_val    695:664  Constant byte ``k`` at bits ``8k+7:8k``
hv_en        696      Set a header-valid bit
hv_idx       702:697  Header-valid bit to set
csum_kind    706:703  Checksum kind of this header (table below)
v4_verify    707      Verify this IPv4 header's checksum
============ ======== =====================================================

Checksum kinds, used by parse entries and deparse slots:

===== ================ =====
Kind  Header           Level
===== ================ =====
0     none
1     IPv4             outer
2     IPv4             inner
3     IPv6             outer
4     IPv6             inner
5     UDP              outer
6     TCP              outer
7     UDP              inner
8     TCP              inner
9     PTP              deparse slots only
10    INT hop latency  deparse slots only
11    INT egress time  deparse slots only
===== ================ =====

Kind 9 marks the PTP header of a deparse program (see PTP correction
update), and kinds 10 and 11 mark the INT time fields (see In-band
telemetry). In a parse entry each of them acts as kind 0.

Start entry (269 bits): ``state`` in bits 7:0 and the key control in bits
268:8. Stack limits (8 bits): VLAN limit in bits 3:0, MPLS limit in bits 7:4.

Parity is even over each part. The stored parity bit is the XOR of the
part's other bits, so an all-zero part has good parity. The register port
computes parity at commit.

Network control words
~~~~~~~~~~~~~~~~~~~~~

Both networks work in place on ``N`` ports. A column exchanges the pair of
ports ``p0`` and ``p1 = p0 + 2^d`` that differ only in bit ``d`` (its
dimension). Switch ``j`` of a column pairs the port ``p0`` formed by inserting
a zero at bit ``d`` of ``j``. A control bit of 1 swaps the pair, 0 passes it
straight. Control bit ``c x N/2 + j`` belongs to switch ``j`` of column
``c``, and column 0 acts first.

- The key inverse butterfly has ``N = 64`` bit ports and six columns with
  dimensions 0, 1, 2, 3, 4, 5. Its input bit ``8k+i`` is bit ``i`` of key byte
  ``k``, and the key is output bits 31:0.
- The extraction Benes network has ``N = 64`` byte ports and 11 columns with
  dimensions 5, 4, 3, 2, 1, 0, 1, 2, 3, 4, 5. Input ``i`` is lookahead byte
  ``i`` and output ``j`` (0 to 31) is slice byte ``j``.
- The deparser Benes network has ``N = 512`` byte ports and 17 columns with
  dimensions 8 down to 0 and back up to 8. Input ``i`` is PHV byte ``i`` and
  output ``j`` is template byte ``j``.

The inverse butterfly can gather any set of key bits, in order, into the low
bits of the key. The bits above the gathered ones are not defined and must be
masked in the TCAM words.

Parse rules
~~~~~~~~~~~

The window ``W`` of a packet reads as ``W[p]`` for ``p < wlen`` and as zero
otherwise. The lookahead of a stage at offset ``off`` is ``LA[i] =
W[off + i]`` for ``i`` from 0 to 63. Each packet starts with ``state`` and
``kctl`` from the start entry, ``off = 0``, both stack counters at zero, no
mark and no error. Stage ``s`` (0 to 11) then does the following, unless the
parse has already ended.

1. Key. Byte ``k`` of the key input is ``LA[byte_sel[k]]`` when
   ``byte_use[k]`` is set and zero otherwise. The key is the inverse butterfly
   output. A used key byte with ``off + byte_sel[k] >= wlen`` is an overrun.
2. Match. The first valid entry, lowest index first, whose value equals
   ``{state, key}`` on every mask bit, matches.
3. Length. ``field = (LA[len_byte] >> len_shift) & (2^len_width - 1)``.
   The length is ``len_const`` (mode 0) or ``field x {1, 4, 8} + len_const``,
   rounded up to a multiple of 4 when ``round4`` is set. The next offset is
   ``off + length``. With mode 1 to 3, ``off + len_byte >= wlen`` is an
   overrun, and in every mode a next offset above ``wlen`` is an overrun.
4. Stack. ``push VLAN`` adds one to the VLAN counter. A counter above its limit
   after the push is depth exceeded. MPLS works the same way.
5. Errors stop the parse at this stage with the first of, in this order:
   parity, overrun, no match, depth exceeded. Only that error's flag is set.
   The stage then writes nothing and the payload offset is
   ``H = min(off, mark)``.
6. Mark. With ``mark_en`` and no mark yet, ``mark = off + mark_const``.
7. Extraction. The Benes network routes ``LA`` onto the 32 slice bytes, and
   constant bytes replace routed ones. With ``stack_sel`` set, the element
   index ``e`` is that counter's value before this stage's push. Every slice
   byte and mask bit then moves up by ``e x stack_stride`` bytes, and bytes
   moved past byte 31 are dropped. The result writes the masked bytes of PHV
   slice ``slice``. With ``hv_en``, header-valid bit ``(hv_idx + e) mod 64``
   is set.
8. IPv4 verify. With ``v4_verify``, ``IHL = LA[0] & 15``. ``IHL < 5``, or a
   sum of the ``4 x IHL`` header bytes other than ``0xFFFF``, flags a
   checksum error (code 5). The parse goes on.
9. Checksum state (below) is updated from ``csum_kind``.
10. ``state``, ``kctl`` and ``off`` take the entry's next state, next key
    control and next offset. With ``accept`` the parse ends, with
    ``H = min(next offset, mark)``.

A parse that ends after the last built stage without an accept is depth
exceeded with ``stop_stage = STAGES`` and ``H = min(off, mark)``. The PHV is
the merge of every stage's result, a later stage winning where two write one byte. ``hv`` and
``hv_parse`` are the OR of the header-valid bits set.

Parse errors
~~~~~~~~~~~~

==== ================ =========================================================
Code Error            Cause
==== ================ =========================================================
1    No match         No valid entry matches ``{state, key}``
2    Window overrun   A key byte, the length field or the next offset lies
                      outside the window
3    Depth exceeded   A stack counter above its limit, or no accept by the last
                      built stage
4    Parity           Bad parity in the TCAM word or short action of any entry
                      at or below the matched index (every entry on a miss), or
                      in the matched wide action
5    IPv4 checksum    Bad IPv4 header checksum, the parse goes on
==== ================ =========================================================

No error drops a packet. Match-action decides what to do.

Checksum state
~~~~~~~~~~~~~~

The parse keeps checksum state for an outer and an inner level. A header of
kind IPv4 or IPv6 at level ``v`` records:

- IPv4: ``pseudo[v]`` as the sum of bytes 12 to 19, ``plen[v] =
  total_length - 4 x IHL``, ``pend[v] = off + 4 x IHL``, and the role residue
  ``sum[v] = fold(~HC + ~S)``, where ``HC`` is bytes 10 and 11 and ``S`` is the
  sum of the ``4 x IHL`` header bytes with bytes 10 and 11 taken as zero.
  ``valid[v]`` is set.
- IPv6: ``pseudo[v]`` as the sum of bytes 8 to 39, ``plen[v]`` as bytes 4 and
  5, ``pend[v] = off + 40``.

A header of kind UDP or TCP at level ``v`` starts the L4 role ``2 + v`` at
``l4 = off`` with protocol 17 or 6. Its checksum word lies at ``l4 + 6`` (UDP)
or ``l4 + 16`` (TCP) and its full length is ``len = plen[v] - (l4 -
pend[v])``, modulo 2^16, with zeros for a level that saw no IP header. At the
end of the parse, with payload offset ``H``:

- ``S`` is the sum of ``pseudo[v]``, the protocol, ``len`` and the window
  bytes ``l4`` to ``H - 1`` taken as words from ``l4``, with the checksum
  word as zero.
- ``B = fold(~HC + ~S)``, byte-swapped when ``H - l4`` is odd, is stored as
  ``sum[2 + v]``. It is the sum of the L4 bytes from ``H`` on, aligned as if
  they started at an even offset.
- ``l4len[v] = len - (H - l4)``, modulo 2^16.
- ``valid[2 + v]`` is set when the checksum word lies wholly below ``H`` and
  is not a zero UDP checksum. This holds over IPv6 as well, so a zero UDP
  checksum leaves the deparser as zero whatever the IP version.

Deparser
--------

Program
~~~~~~~

Each configuration bank holds a deparse program of the 4,352-bit Benes
control and 32 slots in emit order:

========== ======= =====================================================
Field      Bits    Description
========== ======= =====================================================
en         0       Slot in use
hv_idx     6:1     Header-valid bit that emits the slot
pos        15:7    First template byte of the slot
cap        24:16   Capacity in bytes
len_mode   26:25   0 fixed, 1 field x 1, 2 field x 4, 3 field x 8
len_byte   35:27   PHV byte that holds the length field
len_shift  38:36   Right shift of that byte
len_width  42:39   Field width, 0 to 8
len_const  51:43   Constant added to the length
csum_kind  55:52   Checksum kind of the slot
========== ======= =====================================================

Slots must sit in the template in emit order without overlap, so
``pos[k] + cap[k] <= pos[k+1]`` and ``pos + cap <= 512`` for every slot in
use. A program that breaks this rule gives undefined headers. Bits 31:24 of
a slot's upper word are not stored and read as zero.

Rebuilding a packet
~~~~~~~~~~~~~~~~~~~

A return is paired with the head packet of the buffer read stream. The
deparse program of the bank that the return's ``bank`` field names serves it
(see Configuration banks). Then:

1. The Benes network routes the 512 PHV bytes into a 512-byte template image.
2. Slot ``k`` is emitted when ``en`` and ``hv[hv_idx]`` are set. Its length is
   ``len_const`` or ``field x {1, 4, 8} + len_const``, with ``field`` taken from
   PHV byte ``len_byte`` as in the parser. An emitted slot longer than ``cap``
   is a deparse error.
3. The new header region is the concatenation, in slot order, of template
   bytes ``pos`` to ``pos + length - 1`` of every emitted slot. Its length
   is ``H'``. Template bytes past 511 read as zero.
4. Checksums are rewritten in the new header region, IPv4 first, then the
   inner L4 role, then the outer L4 role, so that each sum sees the bytes
   already rewritten.
5. The packet leaves as the new header region followed by its buffer bytes
   from ``H`` to the end. A packet shorter than 60 bytes is padded with
   zero bytes to 60. Its egress port is ``egr_port``.

A dropped return (``drop`` set) and a deparse error both read the buffer
packet and discard it whole. Bytes that the parser skipped without extracting
them, below ``H``, are not sent. A graph that must keep them extracts them or
sets the payload mark.

Checksum rewrite
~~~~~~~~~~~~~~~~

- IPv4 slot of level ``v`` (kind 1 or 2). ``S'`` is the sum of its emitted
  bytes with bytes 10 and 11 taken as zero. When ``hv_parse[hv_idx]`` and
  ``valid[v]`` are set, bytes 10 and 11 become ``~fold(S' + sum[v])``, which
  keeps a checksum that was bad on arrival bad. Otherwise the header was
  inserted and gets ``~S'``.
- L4 slot of level ``v`` (kind 5 to 8), updated only when
  ``hv_parse[hv_idx]`` and ``valid[2 + v]`` are set and its checksum word lies
  wholly inside the new header region. With ``l4'`` the slot's first byte in
  the new header region, ``len' = l4len[v] + H' - l4'``. ``S'`` is the sum of
  the pseudo-header words of the first emitted IPv4 or IPv6 slot of level
  ``v`` (zero if none), the protocol, ``len'`` and the new header bytes ``l4'`` to
  ``H' - 1`` with the checksum word as zero. ``B'`` is ``sum[2 + v]``,
  byte-swapped when ``H' - l4'`` is odd. The checksum becomes
  ``~fold(S' + B')``. A UDP checksum that comes out as ``0x0000`` is sent as
  ``0xFFFF``, because zero means no checksum in UDP.
- IPv6 slots (kinds 3 and 4) only supply the pseudo-header.
- Only the first emitted slot of each kind takes part, and an IPv4 slot
  shorter than 12 bytes is not rewritten.

PTP correction update
~~~~~~~~~~~~~~~~~~~~~

The block is the timestamping point of a one-step IEEE 1588 transparent
clock. For every PTP event message that match-action selects, the deparser
adds the packet's residence time in the switch to the correctionField of its
PTP header and adjusts the UDP checksum that covers the field, at line rate
and without a stall.

A packet is updated when its return has ``ptp`` set, it is kept (no drop and
no deparse error), and the deparse program that serves it emits a slot of
kind 9. The first emitted slot of kind 9 is the PTP slot, and the
correctionField is its bytes 8 to 15 in the new header region, read as one
big-endian 64-bit integer ``c``. When no slot of kind 9 is emitted, or the
PTP slot's emitted length is below 16 bytes, the packet leaves unchanged and
counts in ``PTP_MISSED``. A return with ``ptp`` clear is never updated.

The field leaves as

``c' = (c + E - I + D) mod 2^64``

where ``I`` is the ``ts`` metadata field of the return (the receive time),
``D`` is ``PTP_DELAY`` as a two's complement number, and ``E`` is the egress
time. Let ``m`` be the cycle in which the beat that holds the packet's SOP
segment is taken on ``tx``, and ``s`` the SOP's segment. The bytes ahead of
the SOP are ``B``, the valid bytes of segments 0 to ``s - 1`` of that beat
(64, or ``tx_bytes`` at an EOP) plus 24 for each EOP among them, which covers
the preamble, FCS and gap of each frame that ends ahead of it. Then

``E = ts(m - 3) + floor(B x PTP_BYTE_TIME / 2^16)``

where ``ts(m - 3)`` is the value of ``ts`` three cycles before the take. The
three-cycle lag, like the fixed latencies of the MACs, is a constant that
software folds into ``PTP_DELAY``. Four frames that start in one beat get
four egress times. Releases before 1.4 had a lag of two cycles, and the
third cycle registers ``ts`` at the port.

Exactly one checksum word is adjusted, or none. It is the L4 checksum of the
innermost level (inner ahead of outer) whose slot comes ahead of the PTP
slot in emit order and whose checksum the rewrite step wrote (see Checksum
rewrite). An outer checksum is left alone when the inner one is adjusted,
because the change of the inner checksum word cancels the change of the
field modulo 0xFFFF. A UDP checksum that leaves as zero stays zero, so over
an inner UDP checksum of zero the outer checksum, if written, is adjusted
instead. With ``C`` the word as the rewrite step wrote it, ``M`` the sum of
the four 16-bit words of ``c`` and ``M'`` that of ``c'``, the word becomes
``~sum(~C, ~M, M')``, as in RFC 1624 (Computation of the Internet Checksum
via Incremental Update), section 3. A UDP result of ``0x0000`` is sent as
``0xFFFF``. IPv4 header checksums do not cover the field and are not
changed. A program whose PTP field overlaps a checksum word that the
rewrite step writes gives undefined bytes there.

A beat on ``tx`` holds while it is not taken, with one exception. In a beat
that holds the SOP of an updated packet, the bytes of its field and of its
adjusted checksum word that lie in that beat follow ``ts`` every cycle, as
the rule above gives for a take in that cycle, and every other byte and
signal holds. The egress MAC must use the data of the take cycle. Bytes of
the field or the checksum word that lie in a later beat than the SOP's carry
the values fixed at the take of the SOP beat, and hold like any other byte.

``PTP_DELAY`` is written as two words. A write of ``PTP_DELAY_LO`` stages the
low word, and a write of ``PTP_DELAY_HI`` takes both words into use in one
step, so a packet sees the old or the new value whole. Each packet takes
``PTP_DELAY`` and ``PTP_BYTE_TIME`` when its return is accepted. A return
accepted more than two cycles after the cycle in which the write of
``PTP_DELAY_HI`` or ``PTP_BYTE_TIME`` is taken uses the new value, one
accepted before that cycle uses the old value, and one in between either,
whole.

``PTP_BYTE_TIME`` is unsigned, in units of 2^-32 ns (2^-16 of the
correctionField unit). Its reset value ``0x051EB852`` is 20 ps, the time of
a byte at 400 Gb/s.

In-band telemetry
~~~~~~~~~~~~~~~~~

The block can be the data plane of an INT-MD source or transit hop (In-band
Network Telemetry Dataplane Specification, version 2.1, embedded data), with
INT over UDP or TCP on IPv4 and IPv6, also inside VXLAN or GENEVE. The parse
graph, the match-action pipeline and the deparse program place the hop's
metadata with the deparser's ordinary insertion, compaction and checksum
rewrite. The block itself writes the two fields that only the egress can
know, the hop latency and the egress timestamp, when the packet leaves.

The work is divided as follows:

- The parse graph recognises INT as version 2.1 allows (by DSCP or by a UDP
  destination port), extracts the shim and the INT-MD metadata header, and
  sets the payload mark after the INT-MD header. Earlier hops' metadata
  stays in the body, so the new hop's metadata lands on top of the stack.
  A transit hop re-emits every header up to the end of the INT-MD header,
  so all of them must be extracted, within the lanes' 16 bytes a stage
  (192 bytes a packet). Deeper stacks, such as IPv6 in VXLAN over IPv6 with
  TCP options, can't be INT transit hops.
- The deparse program holds, after the INT-MD header's slot, one slot for
  each metadata field that the block supports, in instruction bitmap order,
  each emitted by a header-valid bit of its own. The hop latency slot has
  kind 10, the egress timestamp slot kind 11, and the other field slots
  kind 0.
- At a transit hop whose remaining hop count is above zero, match-action
  fills the containers of the hop's fields and sets the header-valid bit of
  each field slot that the instruction bitmap asks for. It fills the hop
  latency and egress timestamp containers with all ones, so a field that
  the block does not write reads as not available. It decrements the
  remaining hop count, adds the hop's words to the shim length and its bytes
  to the UDP length and to the IPv4 total length or IPv6 payload length of
  every header that encloses the stack, and sets ``int_md`` when it marks
  a time field slot valid.
- At a transit hop whose remaining hop count is zero, match-action sets the
  E bit, inserts nothing and leaves ``int_md`` clear.
- At a source, match-action also marks an inserted shim and INT-MD header
  valid, with the instruction bitmap, hop metadata length and remaining hop
  count of its domain, and marks INT in the DSCP or UDP port as the domain
  does. The lengths grow by the shim, the header and the hop's metadata.

A return has an INT job when ``int_md`` is set, ``ptp`` is clear, it is kept
(no drop and no deparse error), and the program that serves it emits a
usable INT slot. The first emitted slot of kind 10 is the latency slot,
usable when its emitted length is at least 4 bytes, and the first emitted
slot of kind 11 is the timestamp slot, usable at 8 bytes or more. The field
of a usable slot is its first 4 or 8 bytes in the new header region, and it
is written big-endian. A field whose slot is not emitted, or is emitted
shorter than the field, leaves as the template has it.

A kept return with ``int_md`` set counts once in ``INT_MISSED`` when
``ptp`` is set too, when the program emits no slot of kind 10 or 11, or
when a slot of either kind is emitted shorter than its field. A return with
both ``ptp`` and ``int_md`` gets the PTP update alone, as if ``int_md`` were
clear, and can count in ``PTP_MISSED`` as well. A usable field is written
even when the other slot is short. A return with ``int_md`` clear is never
given INT fields.

With ``E`` the egress time of the packet exactly as under PTP correction
update (the take of the SOP beat with the three-cycle lag, plus the wire
time of the bytes ahead), ``I`` the ``ts`` metadata field of the return,
``D`` the value of ``PTP_DELAY`` and ``G`` the value of ``TS_EGRESS_DELAY``
extended from 32 to 64 bits by its sign:

``R = (E - I + D) mod 2^64``, read as a two's complement number

============== ================================================================
Field          Value
============== ================================================================
Hop latency    ``0`` when ``R < 0``, ``0xFFFFFFFF`` when ``R >= 2^48``,
               otherwise ``floor(R / 2^16)``, in nanoseconds
Egress time    ``floor(((E + G) mod 2^64) / 2^16)`` as a 64-bit number, in
               nanoseconds of the ``ts`` time base
============== ================================================================

The top 16 bits of the egress timestamp are always zero, and it wraps every
2^48 ns (about 78 hours), as ``ts`` does. ``TS_EGRESS_DELAY`` holds the
egress MAC's latency and the lag in units of 2^-16 ns. It is not a
time-of-day offset. ``PTP_DELAY`` serves both the PTP update and the hop
latency, because both measure residence time from the same receive and
egress points.

Exactly one checksum word is adjusted, or none, by the PTP rule. It is the
L4 checksum of the innermost level whose slot comes ahead of the first
written INT field's slot in emit order and whose checksum the rewrite step
wrote. A zero UDP checksum is never written, on IPv4 or on IPv6 (see
Checksum state), so inside a tunnel whose inner UDP checksum is zero the
enclosing written checksum is adjusted. With ``C`` the word as the rewrite
step wrote it, ``M`` the sum of the 16-bit words of the written fields as
the template has them and ``M'`` as they leave, the word becomes
``~sum(~C, ~M, M')``, and a UDP result of ``0x0000`` is sent as ``0xFFFF``.
Each written field must start an even number of bytes after the first byte
of that L4 header, which every INT stack meets because its words are 4-byte
aligned. Otherwise the word is undefined, and so are bytes where an INT
field overlaps the other field or a checksum word that the rewrite step
writes.

A beat that holds the SOP of a packet with an INT job follows ``ts`` while
it waits for ``tx_ready``, as under PTP correction update. Both fields and
the adjusted word follow every cycle where they lie in the SOP beat, and
bytes in later beats carry the values fixed at the take of the SOP beat.

``TS_EGRESS_DELAY`` is taken when the return is accepted, with the same
two-cycle window as ``PTP_DELAY`` (see PTP correction update), so a packet
sees the old or the new value whole.

Multicast copies
~~~~~~~~~~~~~~~~

The match-action pipeline can send up to 16 copies of a packet, each with
its own edits, by returning one PHV for each copy. The returns of one
packet form its group. They are consecutive, carry the packet's ID, bank and
``copies`` field, and are whole PHVs, so the egress port, ``drop``, ``ptp``,
``int_md`` and every container edit belong to one copy. The deparser sends
every kept copy as a packet of its own: its header region is rebuilt from
its own return and its body is the buffered packet read again. The packet
is written to the buffer once. The group tables and the choice of copies
stay in the match-action pipeline.

Read commands. The deparser keeps the ID ``L`` of its last read command,
that command's offer count ``N``, and the number ``k`` of returns with ID
``L`` that it has accepted unmarked. After reset it has no last command.
The returns accepted in one cycle are taken in slot order. For a return
with ID ``r`` and ``d = (r - L) mod 2^16``:

=========================================== ==============================================
Return                                      Outcome
=========================================== ==============================================
No last command, or ``1 <= d < 2^15``       Read command (``r``, the return's ``copies``).
                                            ``L = r``, ``N = copies + 1``, ``k = 1``
``d = 0`` and ``k < N``                     A further copy of the group. ``k = k + 1``
``d = 0`` and ``k >= N``                    Marked, beyond the count of its group
``d >= 2^15``                               Marked, older than the last read command
=========================================== ==============================================

Read commands leave in return order from slot 0, so a cycle whose only
read comes from the return of slot 1 carries it in slot 0. No other return
sends a command, so a packet is never named twice. The ``copies`` of the
later returns of a group is not compared with the first.

Marks. A marked return can never meet an offer. It is rebuilt like any
other, and pairing discards it when it reaches the head, without waiting
for an offer (see Pairing and resynchronisation).

Release commands. A bank switch request records the ID of the last window
that enters the lanes on the old bank, which is the last window to enter up
to the second cycle after the request cycle (see Configuration banks). When
a forced switch end takes effect, the deparser sends one release command
naming that ID. The force takes effect at the later of the request cycle
of the ``DP_CTRL`` write and 64 cycles after the switch's request cycle. The
release leaves alone in its cycle, no earlier than that and at most eight
cycles after it, and ``rtn_ready`` is low in the cycle before it so that no
read command shares that cycle. No release is sent when no
window has entered the lanes since reset. A release naming ``X`` moves the
kept last command to ``L = X``, ``N = 0``, ``k = 0`` when there is no last
command or ``1 <= (X - L) mod 2^16 < 2^15``, so a late return at or before
``X`` is marked. Otherwise the kept state is unchanged. More than ``2^15 - 1``
unnamed packets of the old bank held in the buffer at a release is outside
this specification.

Order. Packets leave on the egress in ID order, and the copies of one
packet in return order. Every kept copy leaves exactly once, and its bytes
from its new header region on are the buffered packet's bytes from ``H``
on. PTP and INT jobs belong to a copy, and each copy's fields are stamped
at its own take.

Pairing and resynchronisation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each offer of the buffer pairs with one unmarked return. Returns and offers
both arrive in ID order, and the copies of a group, which share an ID, pair
in order, so the return and the offer at the pairing heads normally carry
the same ID. A marked return at the head is discarded at once. When the IDs
of an unmarked return and an offer differ, with ``d = (return ID - offer
ID) mod 2^16``:

- ``1 <= d < 2^15``: the offer has no return. It is read and discarded.
- ``d >= 2^15``: the return has no offer. It is discarded.

A group that returns fewer copies than its count leaves offers with no
return, which are discarded against the next group's return or by a forced
switch end. Each discard counts once in ``MAU_MISMATCH`` and sets its
status bit, and pairing then tries again. A discarded return counts there
alone, even when it carries ``drop`` or its program would give a deparse
error, so ``DROPS`` and ``DP_ERR`` count only copies that were paired with
an offer.

A packet finishes at its last offer, the one marked by ``pbr_last``: when
the copy paired with that offer has left the egress, or when that offer is
discarded at pairing (a drop, a deparse error, a resynchronisation discard
or a forced switch end). The earlier offers of a packet never finish it.

An unmarked return and an offer are compared only when both are present.
Pairing waits for the other stream without a time limit, and nothing is
discarded or counted while it waits. Whether a waiting return is held on
the port (``rtn_ready`` low) or taken and held inside is free.

While ``tx_ready`` is high and nothing older waits at pairing, a return
reaches the pairing head at most 43 cycles after it is accepted, and an
offer at most 11 cycles after its SOP segment is taken. A return or offer
waits in a cycle in which it is at the pairing head and pairing takes none
of it, so a marked return never waits.

The packet buffer and the match-action pipeline must be flushed outside the
block whenever ``rst_n`` is asserted, before new packets are accepted,
because IDs restart at 0 and a stale packet would otherwise pair with a new
PHV of the same ID.

Deparse errors
~~~~~~~~~~~~~~

===================== ========================================================
Error                 Cause
===================== ========================================================
Capacity              An emitted slot is longer than its capacity, or the
                      emitted slots add up to more than 512 bytes
No program            The return's bank has not been loaded since reset
Bank mismatch         The return and its offer carry one ID but the return
                      names another bank than the offer's packet (see
                      Configuration banks)
===================== ========================================================

The copy is discarded, ``DP_ERR`` counts it and the status bit is set.
A paired return with ``drop`` set counts only in ``DROPS``, even when its
program would also give a deparse error.

Throughput
~~~~~~~~~~

The deparser must hold 400 Gb/s on the egress bus whatever the edits,
including the insertion or removal of up to 64 bytes of headers. The rule is
stated for an egress whose ready is paced by a deficit meter like the one of
the receive bus. Each beat taken debits its valid bytes plus 24 for each SOP,
the balance gains 150 bytes a cycle and is capped at ``4 x 84`` bytes, in that
order within a cycle, and ``tx_ready`` is high in a cycle when the balance was
at least zero at the end of the previous cycle. The packet buffer offers as stated under Packet
buffer commands. The rule holds for groups of 1 to 16 copies of 64- to
9,216-byte packets, each copy inserting or removing up to 64 bytes, with
returns at two a cycle.

A copy that leaves on the egress is due 32 cycles after the later of two
cycles: the first cycle in which its return is offered (``rtn_valid`` high in
its slot, taken or not) and the cycle in which its packet's EOP is on the
packet buffer write port. A cycle is owed when the oldest copy not yet sent
whole is due. Over every maximal run of ``N`` consecutive owed cycles the egress must
take at least ``150 x (N - 5)`` wire bytes, counted as for the meter. The
five cycles cover the meter's balance at the two ends of the run.

The rule covers streams without drops, deparse errors or resynchronisation
discards, because a discarded copy reads the buffer but sends nothing.

Registers
---------

Map
~~~

============= =============== ====== =========================================================
Address       Name            Type   Description
============= =============== ====== =========================================================
0x0000        ID              RO     0x50505531
0x0004        STATUS          RO     Status bits (below)
0x0008        IRQ_STATUS      W1C    Interrupt status (below)
0x000C        IRQ_ENABLE      RW     Interrupt enable, same bits
0x0010        PARITY_INFO     RO     Last table parity fault
0x0014        DP_CTRL         WO     Bit 0 requests a bank switch, bit 1 forces its end
0x0018        CNT_CLEAR       WO     Bit ``n`` clears counter ``n``
0x0020        CMD             WO     Commit or readback command (below)
0x0030        PTP_DELAY_LO    RW     ``PTP_DELAY`` bits 31:0, staged until ``PTP_DELAY_HI`` is written
0x0034        PTP_DELAY_HI    RW     ``PTP_DELAY`` bits 63:32, takes both words into use
0x0038        PTP_BYTE_TIME   RW     Byte time of the egress port, reset ``0x051EB852``
0x003C        TS_EGRESS_DELAY RW     Egress latency of the INT timestamp, signed, units of 2^-16 ns
0x0100-0x01FC STAGE           RW     Entry staging buffer, 64 words
0x0200-0x02FC RDBK            RO     Readback buffer, 64 words
0x0400-0x0444 COUNT           RO     Counters 0 to 17
0x1000-0x131C DP0             RW     Deparse program of bank 0, 200 words
0x1800-0x1B1C DP1             RW     Deparse program of bank 1, 200 words
============= =============== ====== =========================================================

Reads of write-only registers return zero. ``PTP_DELAY_LO`` and
``PTP_DELAY_HI`` read the value in use, not the staged low word. Any access outside the map, a write
to a read-only register, and the refusals listed below end with SLVERR and
have no effect.

``irq`` is ``|(IRQ_STATUS & IRQ_ENABLE)`` registered, so it follows a
change of either register one cycle later.

STATUS: bit 0 readback data valid, bit 1 active bank (the new bank in a read
taken after a switch's request cycle), bit 2 bank switch pending, bit 3
deparse program of bank 0 loaded, bit 4 deparse program of bank 1 loaded.

IRQ_STATUS and IRQ_ENABLE: bit 0 table parity, bit 1 return mismatch, bit 2
deparse error, bit 3 bus fault, bit 4 header queue overflow, bit 5 readback
done, bit 6 bank switch ended. Bits 31:7 are not stored and read as zero.

PARITY_INFO: bits 3:0 stage, bits 5:4 part (0 TCAM, 1 short action, 2 wide
action), bits 12:8 index, bit 16 bank, bit 31 valid.

Counters
~~~~~~~~

Counters are 32 bits and wrap. Each counts events, and the event column
gives the cycle an event belongs to.

===== ================ ============================================ ==========================================
Index Name             Counts                                       Event
===== ================ ============================================ ==========================================
0     PKTS_IN          Accepted SOPs                                Receive beat of the SOP
1     PHVS_OUT         PHVs sent                                    ``phv_valid`` cycle
2     PKTS_OUT         Copies sent on the egress bus                Cycle the SOP segment is taken
3     HQ_OVERFLOW      Windows discarded by the header queue        Receive beat that completes the window
4     BUS_IDLE_DATA    Data segments outside a packet               Receive beat of the segment
5     BUS_SOP_OPEN     SOPs inside an open packet                   Receive beat of the segment
6     BUS_EOP_IDLE     EOPs outside a packet                        Receive beat of the segment
7     ERR_NO_MATCH     PHVs with the no-match flag                  ``phv_valid`` cycle
8     ERR_OVERRUN      PHVs with the overrun flag                   ``phv_valid`` cycle
9     ERR_DEPTH        PHVs with the depth flag                     ``phv_valid`` cycle
10    ERR_PARITY       PHVs with the parity flag                    ``phv_valid`` cycle
11    ERR_CSUM         PHVs with the IPv4 checksum flag             ``phv_valid`` cycle
12    DP_ERR           Copies discarded by a deparse error          Pairing of the return with its offer
13    MAU_MISMATCH     Returns and offers discarded by              Pairing step that discards it
                       resynchronisation, marked returns and
                       offers discarded by a forced switch end
14    DROPS            Copies dropped by match-action               Pairing of the return with its offer
15    TBL_PARITY       Table parity detections (below)              The detection
16    PTP_MISSED       Copies sent with ``ptp`` set and no usable   Cycle the SOP segment is taken
                       PTP slot (see PTP correction update)
17    INT_MISSED       Copies sent with ``int_md`` set whose INT    Cycle the SOP segment is taken
                       request is not served whole (see In-band
                       telemetry)
===== ================ ============================================ ==========================================

A counter moves no earlier than the cycle of its event and at most 64
cycles after it. Which cycle within that bound is free, and two counters
need not move together. ``IRQ_STATUS`` bits 0 to 4 are set by the events of
``TBL_PARITY``, ``MAU_MISMATCH``, ``DP_ERR``, the three bus fault counters
and ``HQ_OVERFLOW`` respectively, under the same bound.

A packet held on the egress by ``tx_ready`` low is not counted in
``PKTS_OUT`` until its SOP segment is taken. A window discarded by the header
queue is counted when it is discarded, and does not wait for its EOP, which
is marked ``pbw_discard`` and may come many beats later. The pairing of a
return with its offer never comes before the return is accepted or before
the offer's SOP segment is on the buffer read port. With copies, ``PHVS_OUT``
counts one PHV for each packet and ``PKTS_OUT`` one for each copy sent.

A table parity detection is an entry's TCAM word or short action that newly
shows bad parity, or a wide action read with bad parity. ``TBL_PARITY`` adds
every detection of a cycle. Detections are found as follows:

- TCAM words and short actions of both banks are checked all the time,
  whichever bank is active. A part committed
  with bad parity is found when the commit slot writes it, whether or not a
  packet ever looks it up. A slot writes the TCAM word before the short
  action, because the match comes first, so a commit that makes both bad
  gives two detections and leaves ``PARITY_INFO`` on the short action. A
  part counts again only after a commit has given it good parity.
- A wide action is checked when a packet's lookup reads it, and every such
  read is a detection. Each lane reads its own copy, so two packets that
  read a bad wide action in one cycle give two.
- A readback reads the parts without checking them and is never a
  detection.

``PARITY_INFO`` describes the most recent detection and names the bank of the
part. Of the detections of one cycle it keeps the lowest stage, and within a
stage the TCAM word ahead of the short action ahead of the wide action, then
lane 0 ahead of lane 1.

Commit and readback
~~~~~~~~~~~~~~~~~~~

Software writes an entry into the staging buffer and then writes CMD. The
staging buffer holds each part of an entry from a word boundary: the TCAM
word from bit 0 (words 0 to 2), the short action from word 3, and the wide
action from word 4 (words 4 to 26). A start entry sits at bit 0 (words 0 to
8) and the stack limits in word 0.

========= ====== =============================================================
Field     Bits   Description
========= ====== =============================================================
op        1:0    1 commit, 2 readback
table     3:2    0 entry, 1 start entry, 2 stack limits
parts     6:4    Entry parts: bit 4 TCAM word, bit 5 short action, bit 6 wide action
bad_par   7      Commit with inverted parity, to test parity detection
stage     11:8   Stage of the entry or of the limits read back
bank      12     Configuration bank of the entry, start entry or limits
index     20:16  Entry, 0 to 31
========= ====== =============================================================

The command travels down both lanes as a maintenance slot that holds a copy of
the staged data, and each part is written as the slot passes its point of use.
A packet therefore sees every part of a commit wholly before or wholly after
it, in the order of lane entry. Stack limits are kept in every stage. A
limits commit writes every stage's copy as the slot passes it, so a packet
never sees a limit change between stages. Slots leave at most once every 16
cycles, and the write response to CMD returns when the slot enters the
lanes, so the staging buffer can be written again at once.

CMD ends with SLVERR and has no effect when op or table is not defined, an
entry command names no part, a committed wide action has more than 16 bits
set in ``byte_mask``, or the stage is not built. Stages 0 to 11 are built,
or stages 0 to ``STAGES - 1`` in a block built with fewer stages for a
layout run (the ``STAGES`` parameter of ``ppu_top``). The stage field is
checked for entries and stack limits, and ignored for the start entry. A
limits commit that passes the check writes every stage whatever its stage
field, and a limits readback reads the named stage. While a bank switch is
pending, a commit that names the old bank also ends with SLVERR (see
Configuration banks).

A readback returns, in the readback buffer with the staging layout, the
entry parts named in ``parts`` as stored in the named bank (wide action from
lane 0), that bank's start entry, or its limits of the named stage. Either
bank can be read back at any time. Every other word reads as
zero. Word 63 holds the stored parity bits of the parts named in ``parts``
(bit 0 TCAM word, bit 1 short action, bit 2 wide action). The bit of a part
not named reads as zero, and so does word 63 of a start entry or limits
readback. A new readback command
clears ``STATUS`` bit 0. Readbacks complete in order, and ``STATUS`` bit 0
and ``IRQ_STATUS`` bit 5 are set when the data of the most recent readback
command arrives, so the buffer then holds that command's data. Reset does
not clear the readback buffer, so its words are undefined until the first
readback after reset returns.

Configuration banks
~~~~~~~~~~~~~~~~~~~

The block holds two configuration banks. A bank is a whole parse graph (the
TCAM words, short actions and wide actions of every stage, the start entry
and the stack limits) together with a whole deparse program. One bank is
active at a time. Every packet is parsed and deparsed wholly by one bank,
the one that was active when its window entered the lanes, and its PHV
carries that bank in the ``bank`` metadata field.

Software loads the standby bank while traffic runs on the active one, and
then writes ``DP_CTRL`` bit 0 to switch. The request cycle is the cycle in
which that write is taken, the later of its address and data handshakes. A
window that enters the lanes in the third cycle after the request cycle or
later takes the new bank, and a window that enters earlier takes the old
one. Lane entry is observed on the dispatcher interface instance ``lanes`` of
``ppu_top``. Both lanes of one cycle always take the same bank. A switch
costs no slot, stall or window of capacity, and it marks the new bank's
deparse program loaded.

A packet finishes at its last offer, as stated under Pairing and
resynchronisation: when the copy paired with it has left the egress, or
when that offer is discarded at pairing. Buffer packets reach pairing in
lane entry order, but a discard at pairing can finish a packet before an
older kept copy has left the egress. The packets that entered
the lanes with the old bank and had not finished at the request are the old
bank's, and the switch stays pending until every one of them has finished. Then ``STATUS`` bit 2 reads low and
``IRQ_STATUS`` bit 6 is set, both within 64 cycles of that finish. A switch
with no unfinished packet of the old bank ends within 64 cycles of its
request cycle. No packet ID is compared to decide a bank, so the IDs in
flight may span any range. The block counts up to ``2^20 - 1`` packets
between lane entry and finish, and more than that in flight at a switch is
outside this specification.

The deparser knows the bank of each offer without its ID. Buffer packets
are paired or discarded in lane entry order, so the ``n``-th packet whose
last offer pairing takes (paired with a return, or discarded without one)
since reset has the bank of the ``n``-th packet that entered the lanes since
reset, and every offer of a packet has that bank. A return is served by the
deparse program of the bank that its ``bank`` field names. When a return
and its offer carry one ID but the return names the other bank, the copy is
discarded as a bank mismatch deparse error, so a return that names a bank
being rewritten never sends a packet. A paired return with ``drop`` set counts in ``DROPS`` alone, as
under Deparse errors.

While a switch is pending, each of the following ends with SLVERR and has no
effect: a further switch request, a commit (``CMD`` op 1) that names the old
bank, and every deparse program write. A commit to the active bank is a live
commit, atomic for each entry as under Commit and readback, also during a
switch. Readbacks of either bank are always taken.

Force-complete ends a switch that waits for returns that will never come,
for example when the last return of the old bank was lost and traffic
stopped. Writing ``DP_CTRL`` bit 1 while a switch is pending makes pairing
discard every offer of the old bank that reaches the pairing head while no
return is waiting there. Each discard counts in ``MAU_MISMATCH`` and sets
``IRQ_STATUS`` bit 1, and the switch ends when the last old packet has
finished. Because a packet of the old bank can still be in the lanes for 64
cycles after the request cycle, these discards start no earlier than that,
and a force-complete written earlier takes effect then. When it takes
effect, the deparser also sends a release command naming the last window
that entered the lanes on the old bank (see Multicast copies), so that the
buffer offers the old packets that no read command named and pairing
discards them. A return of the old bank that arrives after the release is
marked at acceptance and discarded at the pairing head. A force-complete
while no switch is pending, and a ``DP_CTRL`` write with both bits set, end
with SLVERR and have no effect.

Deparse program words 0 to 135 hold the Benes control, bit ``i`` in word
``i / 32`` bit ``i mod 32``. Slot ``k`` sits in words ``136 + 2k`` (bits
31:0) and ``137 + 2k`` (bits 55:32). Software writes the program of the
standby bank only, and a write to the active bank's program ends with
SLVERR. Parse graph commits and readbacks name their bank in ``CMD`` bit 12.
A commit to the standby bank also travels as a maintenance slot, because a
wide action memory holds both banks behind one port.

Parity of both banks is checked (see Counters). A packet takes the parity
code only from entries of its own bank, so a fault in a bank that no packet
holds is counted, sets ``IRQ_STATUS`` bit 0 and ``PARITY_INFO``, and gives no
packet a code. A readback of the standby bank shows the parity of its wide
actions before a switch.

After reset bank 0 is active, no switch is pending, the TCAM words, short
actions, start entries and stack limits of both banks are zero, and neither
deparse program is loaded. To bring the block up, software commits the parse
graph into bank 1, writes bank 1's deparse program and switches. Release 1.0
held one parse graph, committed live, and switched the deparse program
alone. Its rule that a return accepted in the request cycle took the old
deparse program is replaced by the ``bank`` field of each return.

Where requests meet
-------------------

================================================ ========================================================
Case                                             Outcome
================================================ ========================================================
A commit and a packet at one stage               Lane entry order decides. Packets that entered before
                                                 the slot use the old entry in every part and stage,
                                                 later ones the new entry.
A commit followed by a readback                  Slots keep issue order. The readback returns the
                                                 committed entry.
Two commits back to back                         The second response waits until its slot issues, one
                                                 slot spacing after the first (see Commit and readback).
A readback while the previous one is in flight   Both complete in order, and the buffer keeps the later.
                                                 ``STATUS`` bit 0 is set only by the later one.
An AXI read and write taken in one cycle         Both proceed. A read of the register written in that
                                                 cycle returns the value before the write.
A write and then a read of one register          A read taken in any cycle after the write was taken
                                                 returns the written value, except that a read of
                                                 ``IRQ_STATUS`` taken in the cycle after a W1C write may
                                                 still show the bits it clears.
A read and an internal update in one cycle       The read returns the value before the update. This holds
                                                 for counters, ``STATUS``, ``IRQ_STATUS``,
                                                 ``PARITY_INFO`` and the readback buffer.
A counter update and its clear in one cycle      The counter restarts at that cycle's update.
An ``IRQ_STATUS`` event and its W1C clear        The event wins and the bit stays set.
Several events on one counter in one cycle       Every event counts, for example four bus faults in one
                                                 beat or two PHVs in one cycle.
A counter read shortly after an event            The read may or may not include the event, within the
                                                 bound under Counters.
A ``PKTS_OUT`` read and a SOP held on the egress The packet is not counted before its SOP segment is
                                                 taken (see Counters).
``PTP_DELAY`` or ``PTP_BYTE_TIME`` written while Each packet uses the old or the new value whole, as its
PTP frames are in the deparser                   return's acceptance decides (see PTP correction update).
``TS_EGRESS_DELAY`` or ``PTP_DELAY`` written     Each packet uses the old or the new value of each whole,
while INT packets are in the deparser            as its return's acceptance decides (see In-band
                                                 telemetry).
An INT packet's SOP beat held by ``tx_ready``    Both fields and the adjusted word in that beat follow
low                                              ``ts`` until the take, and the rest of the beat holds.
A return with both ``ptp`` and ``int_md``        The PTP update alone, and one count in ``INT_MISSED``
                                                 (and in ``PTP_MISSED`` too when it has no usable PTP
                                                 slot).
A bank switch between programs with and without  Each packet uses the program of the bank its return
INT slots                                        names. An ``int_md`` return served by a program with no
                                                 INT slot leaves unchanged and counts in ``INT_MISSED``.
A return with ``int_md`` and ``drop``, or with   The packet is discarded as without ``int_md``, and it is
``int_md`` and a deparse error                   not counted in ``INT_MISSED``.
A PTP frame's SOP beat held by ``tx_ready`` low  Its field and checksum bytes in that beat follow ``ts``
                                                 until the take, and the rest of the beat holds (see PTP
                                                 correction update).
A bank switch between programs with and without  Each packet uses the program of the bank its return
a PTP slot                                       names. A ``ptp`` return served by a program without a
                                                 usable PTP slot leaves unchanged and counts in
                                                 ``PTP_MISSED``.
A return with ``ptp`` and ``drop``, or with      The packet is discarded as without ``ptp``, and it is
``ptp`` and a deparse error                      not counted in ``PTP_MISSED``.
A part committed with bad parity                 Found when the slot writes it, with or without traffic
                                                 (see Counters).
Parity detections of several stages in a cycle   Every one counts, and ``PARITY_INFO`` keeps one (see
                                                 Counters).
A switch pending and a program write             SLVERR, the program is unchanged (see Configuration
                                                 banks).
A switch pending and a commit to the old bank    SLVERR, no slot is sent (see Configuration banks).
A switch pending and a commit to the active bank A live commit, taken as when no switch is pending.
A switch request and windows entering the lanes  A window entering the lanes in the third cycle after the
                                                 request cycle or later takes the new bank, an earlier
                                                 one the old bank (see Configuration banks).
A bank request in the cycle a switch ends        A switch request, force-complete, commit to the old bank
                                                 or program write may be taken or refused, which is free.
                                                 Software waits for STATUS bit 2 to read low.
A return naming the other bank than its packet   The packet is discarded as a bank mismatch deparse
                                                 error, or counted in DROPS alone when the return carries
                                                 drop.
Force-complete and a late old-bank return        An offer discarded for want of a return stays
                                                 discarded. A late return at or before the released ID
                                                 is marked and discarded at the pairing head.
A header queue discard next to a switch request  The window never enters the lanes, so it takes no bank
                                                 and is not waited for.
A packet ID wrap during a pending switch         No effect, because no ID is compared to decide a bank.
Reset while a switch is pending                  The switch is dropped. After reset bank 0 is active and
                                                 neither program is loaded (see Reset).
A discarded return that carries ``drop``         Counted in ``MAU_MISMATCH`` alone (see Pairing and
                                                 resynchronisation).
A return or buffer packet, other stream empty    Pairing waits without a time limit (see Pairing and
                                                 resynchronisation). A marked return does not wait.
Two returns of one group in one cycle            The first decides the read command and the second
                                                 counts as a further copy (see Multicast copies).
A group split across return cycles, or across    The group is judged return by return, so a split has
the two slots                                    no effect.
Returns of two groups in one cycle               Two read commands in one cycle, slot 0 for the older.
A group with more returns than its count         The returns past the count are marked and discarded,
                                                 each counted in ``MAU_MISMATCH``.
A group with fewer returns than its count        The offers left over are discarded against the next
                                                 group's return or by a forced switch end, each counted
                                                 in ``MAU_MISMATCH``.
A return older than the last read command        Marked and discarded, counted in ``MAU_MISMATCH``. No
                                                 command is sent, so no packet is named twice.
A forced switch end and returns in one cycle     ``rtn_ready`` is low in the cycle before the release,
                                                 so the release leaves alone in its cycle.
A switch request and windows entering the lanes  The release names the last window entering the lanes
in the next two cycles                           up to the second cycle after the request cycle.
A release naming a packet already gone           The buffer ignores it. The kept last command moves
                                                 forward only if the released ID is newer.
``pbr_last`` on an offer held by ``pbr_ready``   No effect. The mark is taken with the SOP segment.
low
A return offered in the first cycle after reset  Taken in the second cycle (see Reset), and its read
                                                 command leaves in the third.
Reset during an AXI access                       The access is dropped, and no response for it is given
                                                 during or after reset. A bank write taken before reset
                                                 may or may not have reached the bank.
Reset while a commit slot is in the lanes        The slot is lost. A wide action that it was writing is
                                                 undefined until it is committed again.
================================================ ========================================================

Reset
-----

While ``rst_n`` is low every valid output (``pbc_valid`` included),
``rtn_ready``, ``pbr_ready``, every AXI ready and valid, and ``irq`` are low,
and the receive bus is ignored. In the first cycle after reset the block
accepts an AXI request and a receive SOP, and ``pbc_valid``, ``rtn_ready``
and ``pbr_ready`` are low in that cycle. ``rtn_ready`` and ``pbr_ready`` are
high in the second cycle. Reset clears the packet IDs (the next packet
gets 0), the header queue, both lanes, the deparser and its kept last read command,
every counter, ``STATUS``, ``IRQ_STATUS``,
``IRQ_ENABLE``, ``PARITY_INFO``, the entry staging buffer, the start entry,
the stack limits, ``PTP_DELAY`` and its staged low word, ``TS_EGRESS_DELAY``, and every TCAM
word and short action to zero with good parity, so every lookup misses
until entries are committed. ``PTP_BYTE_TIME`` returns to ``0x051EB852``. Wide action
contents are not cleared. Both banks are cleared in this way, neither deparse
program is marked loaded, bank 0 is active and no bank switch is pending. Software must reload the parse graph, the start entry, the limits
and the deparse program. The packet buffer and the match-action pipeline
must be flushed (see Pairing and resynchronisation).

A frame that is leaving on the egress bus when ``rst_n`` falls ends there,
without an EOP, and the rest of it is never sent. The egress MAC must abort
such a frame, as it would a frame with ``tx_err`` set. A packet partly read
from the buffer read port is dropped by the flush in the same way.

Latency
-------

======================================= ============================================
Path                                    Figure
======================================= ============================================
Lane entry to PHV valid                 One constant of at most 56 cycles, on every
                                        path and for every error
Receive SOP beat to PHV valid           At most 72 cycles at line rate
Return accepted to first egress segment At most 32 cycles, with egress ready and the
                                        copy's data waiting, PTP updates, INT
                                        fields and every copy of a group included.
                                        Offers discarded at pairing ahead of the
                                        copy are not included: each takes at
                                        least a cycle.
======================================= ============================================

The testbench observes lane entry on the dispatcher interface instance
``lanes`` of ``ppu_top``.

===================================
Spica-EP interface specification
===================================

1 Design
========

Spica-EP is the transaction layer of a PCIe endpoint with one physical
function (PF) and up to 63 virtual functions (VFs). It sits between the data
link layer of a PCIe controller and an accelerator. It receives and transmits
TLPs over two credit-controlled streams, owns the configuration space of every
function, and carries the trusted traffic of each function on a selective
stream protected with AES-256-GCM. Firmware on the card binds each function to
a stream, locks its configuration and starts it. From then on a change of a
locked field by the host sends the function to ERROR, which fences it and
scrubs its accelerator state.

The accelerator sees a 64-bit AXI4 master for MMIO and a DATA_W-bit AXI4
slave for DMA, both carrying the function number in the user bits, and one
scrub handshake per function. Firmware reaches the block over APB. Everything
runs on one clock.

Two builds come from one RTL source. Their sizes are given in the table
below, and the names in the first column are used throughout this document.

=============  ======  ======  =================================================
Parameter      Large   Small   Meaning
=============  ======  ======  =================================================
DATA_W         512     256     Width of the TLP streams and of the DMA slave
SEG_N          2       1       Segments of 8 DW per beat (TLP starts per beat)
FUNC_N         64      16      Functions, PF included
STREAM_N       16      4       Selective streams
LANES          4       2       AES lanes per direction
TAG_N          128     32      Outstanding DMA reads (read tags)
CTR_W          64      64      Stream counter width
=============  ======  ======  =================================================

A third parameter set (two functions, two streams, four tags, a 4-bit counter)
is used only by the proofs. Every number in this document is for the large
build unless the small value is given as well.

Function 0 is the PF. Function n (1 to FUNC_N-1) is VF n. A function is
*locked* in CONFIG_LOCKED and RUN. BIND assigns a stream to a function in
CONFIG_UNLOCKED, and the assignment takes effect when LOCK completes. From then
until the function returns to CONFIG_UNLOCKED, or its stream is torn down, the
function is *bound*. A function in CONFIG_UNLOCKED is never bound, so its
traffic is clear in both directions.

2 Ports
=======

2.1 Port list
-------------

The clock, reset and TLP stream ports are listed below. Widths use the
parameters of section 1.

======================  ====  =============  ===========================================
Port                    Dir   Width          Description
======================  ====  =============  ===========================================
clk                     in    1              The only clock (480 MHz target)
rst                     in    1              Synchronous reset of the whole block, active high
link_reset              in    1              Hot reset or link down from the controller, active high
s_rx_data               in    DATA_W         Receive beat
s_rx_valid              in    1              Receive beat valid
s_rx_ready              out   1              Receive beat accepted when high with valid
s_rx_sop                in    SEG_N          A TLP starts at DW 0 of segment s
s_rx_eop                in    SEG_N          A TLP ends in segment s
s_rx_eop_ptr            in    3*SEG_N        Last DW of that TLP within segment s
rx_fc_ph_ret            out   1              One posted header credit returned
rx_fc_pd_ret            out   5              Posted data credits returned
rx_fc_nph_ret           out   1              One non-posted header credit returned
rx_fc_npd_ret           out   5              Non-posted data credits returned
m_tx_data               out   DATA_W         Transmit beat
m_tx_valid              out   1              Transmit beat valid
m_tx_ready              in    1              Transmit beat accepted when high with valid
m_tx_sop                out   SEG_N          A TLP starts at DW 0 of segment s
m_tx_eop                out   SEG_N          A TLP ends in segment s
m_tx_eop_ptr            out   3*SEG_N        Last DW of that TLP within segment s
tx_fc_ph_limit          in    8              Posted header credit limit
tx_fc_nph_limit         in    8              Non-posted header credit limit
tx_fc_cplh_limit        in    8              Completion header credit limit
tx_fc_pd_limit          in    12             Posted data credit limit
tx_fc_npd_limit         in    12             Non-posted data credit limit
tx_fc_cpld_limit        in    12             Completion data credit limit
tx_fc_inf               in    6              Infinite credits, {cpld, cplh, npd, nph, pd, ph}
======================  ====  =============  ===========================================

The accelerator ports are listed below. Both AXI4 ports use the standard
signal meanings. The AXI4 signals that are not listed (lock, cache, prot,
QoS, region) are not present and are taken as their default values.

======================  ====  =============  ===========================================
Port                    Dir   Width          Description
======================  ====  =============  ===========================================
m_mmio_awid             out   4              Write ID, always 0
m_mmio_awaddr           out   32             Byte offset in the function's BAR0
m_mmio_awlen            out   8              Beats minus one
m_mmio_awsize           out   3              Always 3 (8 bytes)
m_mmio_awburst          out   2              Always INCR
m_mmio_awuser           out   8              Function number
m_mmio_awvalid          out   1
m_mmio_awready          in    1
m_mmio_wdata            out   64
m_mmio_wstrb            out   8              Enabled bytes
m_mmio_wlast            out   1
m_mmio_wvalid           out   1
m_mmio_wready           in    1
m_mmio_bid              in    4
m_mmio_bresp            in    2
m_mmio_bvalid           in    1
m_mmio_bready           out   1
m_mmio_arid             out   4              Chosen by the block
m_mmio_araddr           out   32             Byte offset in the function's BAR0
m_mmio_arlen            out   8              Beats minus one, at most 7
m_mmio_arsize           out   3              Always 3
m_mmio_arburst          out   2              Always INCR
m_mmio_aruser           out   8              Function number
m_mmio_arvalid          out   1
m_mmio_arready          in    1
m_mmio_rid              in    4
m_mmio_rdata            in    64
m_mmio_rresp            in    2
m_mmio_rlast            in    1
m_mmio_rvalid           in    1
m_mmio_rready           out   1
s_dma_awid              in    4
s_dma_awaddr            in    64             Host address
s_dma_awlen             in    8              Beats minus one
s_dma_awsize            in    3              6 (small build 5)
s_dma_awburst           in    2              INCR
s_dma_awuser            in    8              Function number
s_dma_awvalid           in    1
s_dma_awready           out   1
s_dma_wdata             in    DATA_W
s_dma_wstrb             in    DATA_W/8       Ignored
s_dma_wlast             in    1
s_dma_wvalid            in    1
s_dma_wready            out   1
s_dma_bid               out   4
s_dma_bresp             out   2              OKAY or SLVERR
s_dma_bvalid            out   1
s_dma_bready            in    1
s_dma_arid              in    4
s_dma_araddr            in    64             Host address
s_dma_arlen             in    8              Beats minus one
s_dma_arsize            in    3              6 (small build 5)
s_dma_arburst           in    2              INCR
s_dma_aruser            in    8              Function number
s_dma_arvalid           in    1
s_dma_arready           out   1
s_dma_rid               out   4
s_dma_rdata             out   DATA_W
s_dma_rresp             out   2              OKAY or SLVERR
s_dma_rlast             out   1
s_dma_rvalid            out   1
s_dma_rready            in    1
scrub_req               out   FUNC_N         Scrub request, one bit per function
scrub_ack               in    FUNC_N         Scrub acknowledge, one bit per function
s_msix_valid            in    1              Interrupt request from the accelerator
s_msix_ready            out   1              Interrupt request accepted
s_msix_func             in    8              Function of the interrupt request
s_msix_vector           in    8              Vector of the interrupt request
======================  ====  =============  ===========================================

The firmware ports are listed below.

======================  ====  =============  ===========================================
Port                    Dir   Width          Description
======================  ====  =============  ===========================================
s_apb_psel              in    1              APB select
s_apb_penable           in    1              APB enable (access phase)
s_apb_pwrite            in    1              APB write
s_apb_paddr             in    16             APB byte address
s_apb_pwdata            in    32             APB write data
s_apb_prdata            out   32             APB read data
s_apb_pready            out   1              APB ready
s_apb_pslverr           out   1              APB error, unmapped address
irq                     out   1              Firmware interrupt, level, active high
======================  ====  =============  ===========================================

2.2 Clock and reset
-------------------

Every input is sampled and every output is driven on the rising edge of
``clk``. ``rst`` and ``link_reset`` are synchronous and must be held for at
least one cycle. Their effects are given in section 11.

2.3 TLP streams
---------------

The receive stream (``s_rx_*``) and the transmit stream (``m_tx_*``) use the
same beat format. A beat is SEG_N segments of 8 DW. Wire byte n of a beat is
at ``data[8n+7:8n]``, so DW k of the beat is at ``data[32k+31:32k]`` and the
first wire byte of a DW is in its low bits. The Fmt and Type byte of a TLP
that starts at DW 0 is therefore at ``data[7:0]`` and its Length[7:0] at
``data[31:24]``. Bit fields that the PCIe specification numbers within a DW
are found after swapping the four bytes of that DW.

A TLP starts only at DW 0 of a segment, so in the large build at DW 0 or DW 8.
For each segment s, ``sop[s]`` marks a TLP that starts at DW 8s, ``eop[s]``
marks a TLP that ends in segment s, and ``eop_ptr[3s+2:3s]`` gives the index
of its last DW within the segment (0 to 7). ``eop_ptr`` is meaningful only
with ``eop``. A segment holds at most one start and one end. A TLP that ends
in segment 0 may be followed by a TLP that starts in segment 1 of the same
beat. The DWs after the end of a TLP up to the next segment boundary are
unused and their content is ignored. A beat between the start and the end of
a TLP carries that TLP in every DW. On ``m_tx`` a segment outside every TLP
can also come before a TLP that starts in segment 1 (section 9.4), and its
content is ignored as well.

A beat is transferred in a cycle in which valid and ready are both high.
While valid is high and ready is low, the source holds the beat and its
framing signals unchanged. Valid may be low between two beats of one TLP on
both streams. The block may lower ``s_rx_ready`` for backpressure at any
time. ``s_rx_ready`` is low during ``rst`` and ``link_reset``, and
``m_tx_valid`` is low during both.

The controller delivers only TLPs that passed its data link layer checks.
The TLP digest (ECRC) is not supported. The block never sends one, and a
received TLP that carries one fails the Length check of section 8.3.

2.4 Receive credits
-------------------

The block advertises the receive credits in the table below. The controller
must advertise exactly these values in its initial flow control exchange.
Completion credits are infinite, so there is no completion credit return.

======================  ===========  ===========  ================================
Credit type             Large        Small        Buffer behind it
======================  ===========  ===========  ================================
Posted header (PH)      32           32           Posted buffer, 32 TLPs
Posted data (PD)        512          256          Posted payload, 8 KiB or 4 KiB
Non-posted header       16           16           Non-posted buffer, 16 TLPs
Non-posted data         16           8            Non-posted payload
Completion              infinite     infinite     One 512-byte slot per read tag
======================  ===========  ===========  ================================

A received TLP consumes credits as the PCIe rules count them from its header,
which is one header credit of its type and one data credit per 16 bytes of
payload (Length DW divided by 4, rounded up). The stream prefix and the tag consume no
credit. A configuration write consumes one non-posted header and one
non-posted data credit. A TLP whose Type is reserved consumes credits as a
posted request, and one whose Fmt is not allowed with its Type consumes the
credits of its Type.

The credits of a TLP are returned when its buffer space is freed. This
happens when it has been passed to AXI or to the configuration space, or
has been dropped, whatever its disposition. The return ports are pulses counted per
cycle. ``rx_fc_ph_ret`` high returns one PH credit and ``rx_fc_pd_ret`` returns
its value (0 to 31) in PD credits, and likewise for the non-posted pair.
Returns may be delayed and merged, but the block never returns more credits
than were consumed. The returns are zero during ``rst`` and ``link_reset``,
and credits still pending at a reset are not returned.

2.5 Transmit credits
--------------------

The controller presents the PCIe credit limit of each type (the CREDIT_LIMIT
counters, 8 bits for headers and 12 bits for data, modulo arithmetic). The
block keeps the matching credits-consumed counters, which start at zero when
``rst`` or ``link_reset`` ends. A TLP needs one header credit of its type and
one data credit per 16 bytes of payload, and the prefix and the tag are not
counted. It is sent only when ``(limit - (consumed + need)) mod 2^N`` is at
most ``2^(N-1)`` for both its header and its data counter, where N is the
counter width. The block takes the decision on the TLP as a whole before its first
beat and adds its credits to the consumed counters when its first beat is
transferred. When a bit of ``tx_fc_inf`` is high, that credit type does not
gate and its limit is ignored. The limits must be valid from the first cycle
after ``link_reset`` and ``rst`` end, and may only grow (modulo the counter
width) while the link is up. The block registers each limit and decides on
the value of the previous cycle, so a new limit gates from the cycle after
it is presented and no TLP is granted in the first cycle after a reset.

2.6 MMIO master
---------------

Memory requests that the host sends to a function's BAR0, and that pass the
checks of section 8, leave on the 64-bit AXI4 master. The address is the byte
offset inside the function's BAR0. ``m_mmio_awuser[FUNC_W-1:0]`` and
``m_mmio_aruser[FUNC_W-1:0]`` carry the function number (0 for the PF, n for
VF n), and the upper user bits are zero.

A posted memory write becomes exactly one write burst. Its address is the
TLP's address with bits [1:0] zero, which may be unaligned to 8 bytes
(AXI permits an unaligned start). The burst has ``awsize`` 3, ``awburst``
INCR and as many beats as 8-byte words the TLP touches. Payload byte i of the
TLP goes to byte lane (address + i) mod 8 with no swap. ``wstrb`` marks
exactly the bytes enabled by the First and Last DW Byte Enables, so a write
with no enabled byte is a one-beat burst with ``wstrb`` zero. Every write uses
``m_mmio_awid`` 0, so writes complete in the order they were issued.

A memory read becomes one read burst per 64-byte aligned block that it
touches, issued in ascending address order with ``arsize`` 3 and ``arburst``
INCR, so no burst exceeds 8 beats. The first burst starts at the TLP's
address with bits [1:0] zero, and each later one at the start of its block.
A read with no enabled byte is a one-beat read of its DW. ARID values are chosen by the block and the slave must follow
the AXI ID rules. The read data becomes completions as given in section 9.2.

A write response other than OKAY is logged (section 8.5) and has no other
effect. For a read, SLVERR on any beat ends the request with a completer abort
(CA) completion and DECERR ends it with an unsupported request (UR)
completion. Completions already sent for earlier blocks of the request stay
sent, the error completion carries no data, and the data of later blocks is
discarded.

The block accepts every B and R beat (``bready`` and ``rready`` high) except
during ``rst``.

Requests to the MSI-X table and PBA ranges of section 13.1 never reach AXI.
The MMIO master hands them to the MSI-X unit in the order it takes them, and
the MSI-X unit completes the reads. A table write is handed over only after
every earlier write has its B response, and a table read waits for earlier
writes as an AXI read does. Both carry the requester ID, tag, TC and Attr of
their TLP for the completion, and its received header for the header log of
a table access of the wrong size.

A request taken while its function is fenced is not issued. A write is
dropped, and a read ends with one CA completion without data, queued behind
the completions of earlier reads. When the fence rises while a read is being
issued, its bursts not yet offered on AR are never issued, and the read ends
with one CA completion once the bursts already issued have returned.

2.7 DMA slave
-------------

The accelerator issues DMA through the DATA_W-bit AXI4 slave.
``s_dma_awuser`` and ``s_dma_aruser`` carry the function number in the same
way as on the MMIO master. The legal bursts are INCR bursts of full width
(``axsize`` 6 in the large build, 5 in the small build) with an address
aligned to DATA_W/8 bytes and any length up to 256 beats. WSTRB is ignored,
and every byte of every beat is written.

A request is refused with SLVERR in any of the cases below. A refused write
still accepts all its W beats and then returns one SLVERR response, and a
refused read returns its full number of beats with zero data and SLVERR.

- The burst is not INCR, not full width, or its address is not aligned.
- The function number is FUNC_N or more, or the VF does not exist (VF Enable
  clear, or its number is above NumVFs).
- Bus Master Enable of the function is clear.
- The function is in CONFIG_LOCKED or ERROR, or is fenced.
- The function waits for quiescence (section 6.2).
- ``link_reset`` is asserted.

A write burst is split into MWr TLPs of at most the function's Max Payload
Size, at addresses aligned to that size. The B response returns once every
TLP of the burst is queued for transmission. A read burst is split into MRd
TLPs of at most the function's Max Read Request Size (512 bytes at most), at
addresses aligned to that size. Each MRd takes one read tag and its 512-byte
slot in the completion buffer. When no tag is free, the AR channel waits.
A burst that crosses a 4 KiB boundary is not checked and is split like any
other.

The R beats of one MRd are released only when all completions of that MRd
have arrived and verified. Within one ID the R beats follow AXI order, and
between IDs the order is free. The first row of the oldest waiting MRd of
each ID is copied aside as it is written, so its first R beat can leave in the
cycle after the last verdict (section 12.1). The second beat then follows two
cycles later, and the rest one per cycle. The beats of an MRd carry SLVERR with zero
data when the MRd failed, which happens on a completion with a status other
than Successful Completion, a poisoned completion, a tag failure of one of
its completions, a completion timeout, or a fence of its function (section
6.3). The other MRds of the same burst are not affected. B responses also
follow AXI order within one ID, and the order between IDs is free.

2.8 Scrub handshake
-------------------

Each function has a four-phase scrub handshake. The block raises
``scrub_req[f]`` only while ``scrub_ack[f]`` is low. The accelerator clears
every state of the function and then raises ``scrub_ack[f]``. The block then
lowers ``scrub_req[f]``, and the accelerator lowers ``scrub_ack[f]``. The
scrub is done when ``scrub_ack[f]`` falls. While ``scrub_req[f]`` is high the
function has no AXI transaction in flight and the block starts none for it.
The conditions that raise ``scrub_req`` are given in section 6.3.

2.9 MSI-X request
-----------------

The accelerator requests an interrupt of function ``s_msix_func`` and vector
``s_msix_vector`` by raising ``s_msix_valid``, and the request is taken in a
cycle in which ``s_msix_ready`` is also high. The function and vector must be
held until then. A request that is taken is decided by the rules of section
13.2, and no answer other than ``s_msix_ready`` is returned, so a dropped
request is not seen by the accelerator.

``s_msix_ready`` is low while ``rst`` or ``link_reset`` is asserted. It can
also be low for some cycles while the MSI-X unit serves a host access, a DOE
interrupt or a pending vector, or while an error message waits for the
transmit posted queue.

2.10 APB and interrupt
----------------------

APB follows the usual two-phase protocol. The block may hold
``s_apb_pready`` low in the access phase to add wait states, and holds it low
during ``rst``. A read of SNAP_DATA and every access to the DOE window take
wait states, and every other access takes none. A DOE access is handed to
the DOE unit once, so a read of DOE_REQ_DATA advances its pointer by exactly
one. ``s_apb_pslverr`` is high in the access phase of a transfer to an
address outside the map, which reads zero and ignores the write. Reads of
write-only registers return zero, and writes to read-only registers are
ignored. The register map is given in section 5.

``irq`` is high while ``rst`` is low and any bit of IRQ_STATUS is set
together with the same bit of IRQ_ENABLE. It is taken directly from the two registers, so it rises in
the cycle after the event that sets the status bit.

3 Stream TLP format
===================

3.1 Layout
----------

A stream TLP is a prefix, the standard header, the payload and a tag. A TLP
without a prefix is clear. The Length field counts only the payload. The
fields are listed in wire order in the table below. The DW values use the
PCIe convention, in which bits [31:24] hold the first wire byte of the DW.

==============  =======  ==========================================================
Field           Size     Content
==============  =======  ==========================================================
Prefix DW0      1 DW     [31:24] type 0x9E, [23:16] stream, [15:14] sub-stream,
                         [13] key set, [12] discard, [11:0] zero
Prefix DW1      1 DW     Counter [63:32]
Prefix DW2      1 DW     Counter [31:0]
Header          3, 4 DW  Standard TLP header, in clear
Payload         Length   Ciphertext of the payload
Tag             4 DW     GCM tag, tag byte 0 first on the wire
==============  =======  ==========================================================

The sub-stream follows the TLP type: 0 for posted requests (memory writes and
messages), 1 for non-posted requests, 2 for completions. Sub-stream 3 is never
used. The shortest stream TLP is 10 DW, so at most one stream TLP starts in a
beat. Configuration requests are always clear. A TLP with Fmt 100 and a first
byte other than 0x9E is malformed.

3.2 IV, AAD and tag
-------------------

Each TLP is one AES-256-GCM message with the 96-bit IV and the AAD below,
both built with the discard bit forced to zero.

- IV (12 bytes): the four bytes of prefix DW0, then the eight counter bytes,
  most significant first. The pre-counter block is J0 = IV || 00 00 00 01.
- AAD (16 or 20 bytes): the four bytes of prefix DW0, then the 12 or 16
  header bytes.
- Text: the payload bytes, Length times 4. The byte enables do not trim it.
- Length block: be64(AAD bits | discard << 63) || be64(text bits).

The discard bit is authenticated as the most significant bit of the AAD
length, which is otherwise always zero. The length block is the last block
hashed, so the tag of a discard TLP equals the tag of the same TLP without
discard XOR H, where H = E(K, 0^128). The tag is the standard GCM tag over
this message.

3.3 Counters
------------

A counter is kept per direction, stream, sub-stream and key set. Loading a
key sets its counter to the start value written with it. The first TLP sent
or expected with that key carries the start value, and each later TLP
carries the next value. The receiver requires exactly the expected counter,
and a different value fails the stream. The transmitter uses each value once.
After a TLP with the all-ones counter, the sub-stream of that key set is
exhausted. The transmitter then sends no further TLP of that sub-stream,
discards its TLPs before a counter is assigned and fails the stream, and the
receiver fails the stream on the next TLP that names it.

Every stream TLP of an active stream with a valid key, other than a
malformed one (section 8.3), advances the receive counter once its counter
has matched, whatever the disposition of the TLP.
Discard TLPs advance the counter too.

3.4 Keys
--------

The key of a TLP is selected by direction, stream, sub-stream and key set.
Each direction holds STREAM_N x 3 x 2 keys. Each key has a valid bit, which is
cleared when a load or zeroization of that key starts and set when its last
row has been written. The rows of a key are rewritten in a wave that follows
every TLP whose rows were already being read, so such a TLP finishes with the
old key.

A transmit TLP takes its key set and its counter together, in the cycle in
which the transmit stream engine first offers it to the GCM. That cycle reads
the stream's current transmit key set, the valid bit of the key and the
counter of its stream, sub-stream and key set. A TLP that has not been offered
when a KEYSET command takes effect therefore leaves under the new set. The
TLPs of one stream and sub-stream leave ``m_tx`` with exactly one switch
point per KEYSET. The old set's counters run consecutively up to it and the
new set's counters run consecutively after it.

A load or zeroization of a transmit key does not rewrite its rows while a TLP
offered with that key still waits for the GCM to take it. That TLP leaves
normally, encrypted under the old key with its assigned counter. The valid
bit still clears when the load or zeroization starts, so a TLP offered later
finds the key invalid (section 9.4). The wait ends when the GCM takes the
waiting TLP, and it adds to the load time of section 5.3.

A received TLP finds its key valid only if the key was valid both when the
GCM took its descriptor, which is when its rows start to be read, and when its
first beat entered the GCM. A TLP that races a load of its key therefore
either finds the key invalid and fails its stream with cause 5 (section 8.4),
or finds it valid and is decrypted with the new rows only. A mix of old and
new rows never fails its tag.

3.5 Worked example
------------------

The example is a posted write of 8 bytes on stream 5, sub-stream 0, key set 1,
counter 0x102, from requester 03:00.0 to address 0x8000_1000. The key is the
bytes 00 01 02 ... 1F and the plaintext is 10 11 12 13 14 15 16 17. The bytes
of each piece, in wire order, are listed below.

======================  ======================================================
Piece                   Bytes (hex, wire order)
======================  ======================================================
Prefix DW0              9E 05 20 00, or 9E 05 30 00 with the discard bit set
Counter                 00 00 00 00 00 00 01 02
Header                  40 00 00 02 03 00 00 FF 80 00 10 00
IV                      9E 05 20 00 00 00 00 00 00 00 01 02
AAD                     9E 05 20 00 40 00 00 02 03 00 00 FF 80 00 10 00
Ciphertext              5B D1 CD 25 05 44 1F 6A
Length block            00 00 00 00 00 00 00 80 00 00 00 00 00 00 00 40
Length block, discard   80 00 00 00 00 00 00 80 00 00 00 00 00 00 00 40
H                       F2 90 00 B6 2A 49 9F D0 A9 F3 9A 6A DD 2E 77 80
Tag                     FD B3 A2 3C 26 0C 5D B7 DA EE 31 5E 9B C0 40 7C
Tag, discard            0F 23 A2 8A 0C 45 C2 67 73 1D AB 34 46 EE 37 FC
======================  ======================================================

The TLP is 12 DW. Started at DW 0 of a large-build beat, it sets ``sop[0]``,
``eop[1]`` and ``eop_ptr[5:3]`` = 3. The DWs of the beat read as below.

=====  ======================  ==============
DW     Bits of s_rx_data       Value
=====  ======================  ==============
0      [31:0]                  0x0020059E
1      [63:32]                 0x00000000
2      [95:64]                 0x02010000
3      [127:96]                0x02000040
4      [159:128]               0xFF000003
5      [191:160]               0x00100080
6      [223:192]               0x25CDD15B
7      [255:224]               0x6A1F4405
8      [287:256]               0x3CA2B3FD
9      [319:288]               0xB75D0C26
10     [351:320]               0x5E31EEDA
11     [383:352]               0x7C40C09B
=====  ======================  ==============

With PF BAR0 at 0x8000_0000 and the function in RUN on stream 5, the write
reaches the MMIO master as one beat at address 0x1000 with ``wstrb`` 0xFF,
``wdata`` 0x1716151413121110 and ``awuser`` 0.

4 Configuration space
=====================

4.1 Routing IDs and bus number
------------------------------

The configuration space follows the layouts of the Linux header pci_regs.h,
and its names are used below. Routing is ARI style. The PF is function 0 and
VF n is function n, so the routing ID of function f is {bus, f[7:0]}, which
matches First VF Offset 1 and VF Stride 1. There is no ARI capability.

The bus number is captured from the routing ID of every Type 0 configuration
write, except as section 7.3 restricts it. It is zero after ``rst`` and
``link_reset``. Requests that the block sends use the captured bus.

A configuration request to function f is completed by that function when f
is below FUNC_N and, for a VF, VF Enable is set and f is at most NumVFs.
Otherwise it gets UR.

4.2 Type 0 header
-----------------

The header values of the PF and of a VF are given below. RW marks a field
that the host can write, and RO a constant. VENDOR_ID is a parameter of the
top level with default 0x1234.

================================  =========================  =========================
Register (offset)                 PF                         VF
================================  =========================  =========================
PCI_VENDOR_ID (0x00)              VENDOR_ID                  0xFFFF
PCI_DEVICE_ID (0x02)              0x5350                     0xFFFF
PCI_COMMAND (0x04)                MEMORY, MASTER, PARITY,    MASTER RW, other bits 0
                                  SERR, INTX_DISABLE RW,
                                  other bits 0
PCI_STATUS (0x06)                 CAP_LIST 1, error bits     CAP_LIST 1, error bits
                                  W1C                        W1C
PCI_CLASS_REVISION (0x08)         0x12000001                 0x12000001
PCI_CACHE_LINE_SIZE (0x0C)        RW, no effect              0
PCI_LATENCY_TIMER (0x0D)          0                          0
PCI_HEADER_TYPE (0x0E)            0x00                       0x00
PCI_BIST (0x0F)                   0                          0
PCI_BASE_ADDRESS_0 (0x10)         64-bit memory, 1 MiB:      0
                                  [31:20] RW, [3:0] 0100
PCI_BASE_ADDRESS_1 (0x14)         upper 32 bits, RW          0
PCI_BASE_ADDRESS_2 to 5 (0x18)    0                          0
PCI_CARDBUS_CIS (0x28)            0                          0
PCI_SUBSYSTEM_VENDOR_ID (0x2C)    VENDOR_ID                  VENDOR_ID
PCI_SUBSYSTEM_ID (0x2E)           0x5350                     0x5351
PCI_ROM_ADDRESS (0x30)            0                          0
PCI_CAPABILITY_LIST (0x34)        0x40                       0x40
PCI_INTERRUPT_LINE (0x3C)         RW, no effect              0
PCI_INTERRUPT_PIN (0x3D)          0 (no INTx)                0
================================  =========================  =========================

The error bits of PCI_STATUS ([15:11]) and PCI_EXP_DEVSTA ([3:1]) are held by
the error unit (section 13.4). A read shows the unit's bits of the function,
and a W1C write of them is passed to the unit, which clears them. The VF BAR is
in the PF's SR-IOV capability, and VF n responds at VF BAR0 + (n-1) x 64 KiB.

4.3 Capabilities
----------------

The capability chains of the standard and the extended space are listed
below.

==========  ==================================  ==========  ==========  =====
Offset      Capability                          PF          VF          Size
==========  ==================================  ==========  ==========  =====
0x40        PCI Express (PCI_CAP_ID_EXP), v2    yes         yes         0x3C
0x80        MSI-X (PCI_CAP_ID_MSIX)             yes         yes         0x0C
0x90        Vendor specific (PCI_CAP_ID_VNDR)   yes         yes         0x10
0x100       AER (PCI_EXT_CAP_ID_ERR), v2        yes         yes         0x40
0x140       SR-IOV (PCI_EXT_CAP_ID_SRIOV)       yes         no          0x40
0x180       DOE (PCI_EXT_CAP_ID_DOE)            yes         no          0x18
==========  ==================================  ==========  ==========  =====

The standard chain is 0x40, 0x80, 0x90, end. The PF's extended chain is AER
at 0x100, SR-IOV at 0x140 and DOE at 0x180, end. A VF's extended chain is AER
alone, with next pointer 0, and a VF reads 0 from 0x140 to 0x1FF. Every offset
of the configuration space that no register occupies reads zero and ignores
writes.

4.4 PCI Express capability
--------------------------

The PCI Express capability is a version 2 endpoint capability. The values of
the PF and of a VF are the same except where the table says otherwise.

==============================  ========================================================
Register                        Value
==============================  ========================================================
PCI_EXP_FLAGS                   0x0002 (version 2, endpoint)
PCI_EXP_DEVCAP                  0x10008021: Max_Payload 256 bytes, Extended Tag,
                                Role-Based Error Reporting, FLR
PCI_EXP_DEVCTL                  Bits [14:0] RW. BCR_FLR (Initiate FLR) writes 1 and
                                reads 0. PHANTOM and AUX_PME are stored with no
                                effect, and so is RELAX_EN, because requests carry
                                Attr zero. Reset value 0x2910 (RELAX_EN, EXT_TAG,
                                NOSNOOP_EN, READRQ 512 bytes, PAYLOAD 128 bytes)
PCI_EXP_DEVSTA                  NFED, FED, URD RW1C, from the error unit. CED 0.
                                TRPND is 1 while the function has read tags
                                outstanding or orphaned
PCI_EXP_LNKCAP                  Large: 32 GT/s x8. Small: 16 GT/s x8. VF: 0
PCI_EXP_LNKCTL                  PF: ASPMC, RCB, CCC, ES, HAWD RW (mask 0x02CB). VF: 0
PCI_EXP_LNKSTA                  PF: the LNKCAP speed and width. VF: 0
Slot and root registers         0
PCI_EXP_DEVCAP2                 0x00000011: Completion Timeout Range A and Disable
PCI_EXP_DEVCTL2                 COMP_TIMEOUT and COMP_TMOUT_DIS RW, other bits 0
PCI_EXP_LNKCAP2                 Large 0x3E, small 0x1E (PF). VF: 0
PCI_EXP_LNKCTL2                 PF: target speed = LNKCAP speed, writes ignored. VF: 0
Other registers                 0
==============================  ========================================================

PAYLOAD accepts the codes 0 (128 bytes) and 1 (256 bytes). A write of a
larger code stores 1. READRQ codes above 2 are stored and act as 512 bytes.
COMP_TIMEOUT and COMP_TMOUT_DIS are stored but do not change the completion
timeout of section 12.1, because the tags of a fenced function must retire.

4.5 MSI-X capability
--------------------

The MSI-X structures are in BAR0. The values are listed below.

==================  ==========================  ==========================
Register            PF                          VF
==================  ==========================  ==========================
PCI_MSIX_FLAGS      QSIZE 31 (32 vectors),      QSIZE 7 (8 vectors),
                    ENABLE and MASKALL RW       ENABLE and MASKALL RW
PCI_MSIX_TABLE      0x000F0000 (BIR 0)          0x0000E000 (BIR 0)
PCI_MSIX_PBA        0x000F8000 (BIR 0)          0x0000F000 (BIR 0)
MSI-X region        BAR0 0xF0000 to 0xFFFFF     BAR0 0xE000 to 0xFFFF
==================  ==========================  ==========================

Requests to the MSI-X region are routed like any other request to the
function's BAR0. The table and PBA are served by the MSI-X unit as section
13.1 gives, and other offsets of the region reach the MMIO master.

4.6 Security capability
-----------------------

The vendor-specific capability shows the interface state to the host. It is
read-only. Its layout is given below.

========  =====================================================================
Offset    Content
========  =====================================================================
0x90      [7:0] 0x09, [15:8] next 0, [23:16] length 0x10, [31:24] 0
0x94      [1:0] interface state, [2] bound, [15:8] bound stream, free while [2]
          is clear
0x98      [15:0] lock generation, incremented each time the function enters
          CONFIG_LOCKED, cleared only by ``rst``
0x9C      0
========  =====================================================================

The interface state codes are those of IF_STATUS (section 5.2).

4.7 SR-IOV capability
---------------------

The PF's SR-IOV capability is at 0x140. Its values are listed below.

========================  ========================================================
Register                  Value
========================  ========================================================
Header (0x140)            0x18010010 (ID 0x0010, version 1, next 0x180)
PCI_SRIOV_CAP             0
PCI_SRIOV_CTRL            VFE, MSE, ARI RW, other bits 0
PCI_SRIOV_STATUS          0
PCI_SRIOV_INITIAL_VF      FUNC_N-1
PCI_SRIOV_TOTAL_VF        FUNC_N-1
PCI_SRIOV_NUM_VF          RW. A value above TotalVFs stores TotalVFs. Writes are
                          ignored while VF Enable is set
PCI_SRIOV_FUNC_LINK       0
PCI_SRIOV_VF_OFFSET       1
PCI_SRIOV_VF_STRIDE       1
PCI_SRIOV_VF_DID          0x5351
PCI_SRIOV_SUP_PGSIZE      0x553
PCI_SRIOV_SYS_PGSIZE      RW in the supported bits, reset value 1 (4 KiB)
PCI_SRIOV_BAR (VF BAR0)   64-bit memory, 64 KiB per VF: [31:16] RW, [3:0] 0100
VF BAR1                   Upper 32 bits, RW
VF BAR2 to 5, VFM         0
========================  ========================================================

The VF BAR aperture stays 64 KiB whatever the System Page Size. Clearing VF
Enable, by a write or by a PF function-level reset, resets every VF as a
function-level reset does (section 11.3).

4.8 AER and DOE capabilities
----------------------------

The AER registers of every function (0x100 to 0x13F) belong to the error unit
and the PF's DOE registers (0x180 to 0x197) to the DOE unit. Their values are
given in sections 13.3 and 13.5. The configuration space passes each read and
each applied write in these ranges to the owning unit as one access with the
function, DW index and byte enables of the request, and the completion is sent
once the unit has answered. Configuration requests are served one at a time,
so accesses reach the units in the order received. A write that the write
filter stops (section 7) is not passed on.

Every function-level reset, including one written to a function in ERROR, is
reported to the error unit and the DOE unit (``func_reset_valid``) for one
cycle, the first in which the function's configuration registers hold their
reset values. The error unit sees a VF Enable clear from VF Enable itself.

5 Register map
==============

5.1 Map
-------

Firmware sees the 32-bit registers below at byte offsets of the APB port.

=================  =================  ======  ===========================================
Offset             Name               Access  Content
=================  =================  ======  ===========================================
0x0000             ID                 RO      0x53504B01
0x0004             BUILD              RO      Build sizes
0x0008             STATUS             RO      Busy flags and link reset
0x0010             IRQ_STATUS         W1C     Interrupt events
0x0014             IRQ_ENABLE         RW      Interrupt enables, same bits
0x0020             CMD                WO      Firmware command
0x0024             CMD_STATUS         RO      Command progress and result
0x0100 to 0x011C   KEY_DATA0 to 7     WO      Key bytes
0x0120             KEY_CTR_LO         WO      Counter start [31:0]
0x0124             KEY_CTR_HI         WO      Counter start [63:32]
0x0128             KEY_CTL            WO      Key load control, starts the load
0x012C             KEY_STATUS         RO      Key load status
0x0200             SNAP_SEL           RW      Lock snapshot select
0x0204             SNAP_DATA          RO      Selected snapshot word
0x0400 + 4*s       STREAM_STATUS[s]   RO      Stream s, s below STREAM_N
0x0800 + 4*f       IF_STATUS[f]       RO      Function f, f below FUNC_N
0x1000 to 0x1FFF   DOE                RW      DOE firmware registers (section 13.6)
0x2000             DISCARD_COUNT      RO      Discard TLPs received
=================  =================  ======  ===========================================

5.2 Fields
----------

The fields of each register are listed below. Bits not listed read zero.
IRQ_ENABLE has the same bits as IRQ_STATUS.

+----------------------+-----------+----------------------------------------------------------+
| Register             | Bits      | Field                                                    |
+======================+===========+==========================================================+
| BUILD                | [7:0]     | FUNC_N                                                   |
+                      +-----------+----------------------------------------------------------+
|                      | [15:8]    | STREAM_N                                                 |
+                      +-----------+----------------------------------------------------------+
|                      | [23:16]   | LANES                                                    |
+                      +-----------+----------------------------------------------------------+
|                      | [31:24]   | log2 of TAG_N                                            |
+----------------------+-----------+----------------------------------------------------------+
| STATUS               | [0]       | Zeroization in progress                                  |
+                      +-----------+----------------------------------------------------------+
|                      | [1]       | Key load in progress                                     |
+                      +-----------+----------------------------------------------------------+
|                      | [2]       | Command in progress                                      |
+                      +-----------+----------------------------------------------------------+
|                      | [3]       | ``link_reset`` asserted now                              |
+----------------------+-----------+----------------------------------------------------------+
| IRQ_STATUS           | [0]       | Command done                                             |
+                      +-----------+----------------------------------------------------------+
|                      | [1]       | Key load done                                            |
+                      +-----------+----------------------------------------------------------+
|                      | [2]       | Key load refused                                         |
+                      +-----------+----------------------------------------------------------+
|                      | [3]       | A function entered ERROR                                 |
+                      +-----------+----------------------------------------------------------+
|                      | [4]       | A stream failed                                          |
+                      +-----------+----------------------------------------------------------+
|                      | [5]       | A scrub handshake finished                               |
+                      +-----------+----------------------------------------------------------+
|                      | [6]       | Zeroization finished                                     |
+                      +-----------+----------------------------------------------------------+
|                      | [7]       | ``link_reset`` asserted                                  |
+                      +-----------+----------------------------------------------------------+
|                      | [8]       | DOE firmware event (section 13.6)                        |
+                      +-----------+----------------------------------------------------------+
|                      | [9]       | An error was logged in an AER status register            |
+----------------------+-----------+----------------------------------------------------------+
| CMD                  | [3:0]     | Opcode                                                   |
+                      +-----------+----------------------------------------------------------+
|                      | [15:8]    | Function                                                 |
+                      +-----------+----------------------------------------------------------+
|                      | [23:16]   | Stream                                                   |
+                      +-----------+----------------------------------------------------------+
|                      | [24]      | Key set                                                  |
+----------------------+-----------+----------------------------------------------------------+
| CMD_STATUS           | [0]       | Busy                                                     |
+                      +-----------+----------------------------------------------------------+
|                      | [7:4]     | Status of the last command                               |
+                      +-----------+----------------------------------------------------------+
|                      | [11:8]    | Opcode of the last command                               |
+----------------------+-----------+----------------------------------------------------------+
| KEY_DATAn            | [31:0]    | Key bytes 4n to 4n+3, byte 4n in [7:0]                   |
+----------------------+-----------+----------------------------------------------------------+
| KEY_CTL              | [0]       | Direction, 0 receive, 1 transmit                         |
+                      +-----------+----------------------------------------------------------+
|                      | [2:1]     | Sub-stream                                               |
+                      +-----------+----------------------------------------------------------+
|                      | [3]       | Key set                                                  |
+                      +-----------+----------------------------------------------------------+
|                      | [15:8]    | Stream                                                   |
+----------------------+-----------+----------------------------------------------------------+
| KEY_STATUS           | [0]       | Load in progress                                         |
+                      +-----------+----------------------------------------------------------+
|                      | [1]       | Last KEY_CTL write refused                               |
+                      +-----------+----------------------------------------------------------+
|                      | [2]       | Zeroization in progress                                  |
+----------------------+-----------+----------------------------------------------------------+
| SNAP_SEL             | [7:0]     | Function                                                 |
+                      +-----------+----------------------------------------------------------+
|                      | [23:16]   | Snapshot word                                            |
+----------------------+-----------+----------------------------------------------------------+
| STREAM_STATUS[s]     | [0]       | Active                                                   |
+                      +-----------+----------------------------------------------------------+
|                      | [1]       | Failed                                                   |
+                      +-----------+----------------------------------------------------------+
|                      | [4:2]     | Failure cause                                            |
+                      +-----------+----------------------------------------------------------+
|                      | [5]       | Transmit key set                                         |
+                      +-----------+----------------------------------------------------------+
|                      | [13:8]    | Receive key valid, bit 8 + 2*sub-stream + key set        |
+                      +-----------+----------------------------------------------------------+
|                      | [21:16]   | Transmit key valid, bit 16 + 2*sub-stream + key set      |
+----------------------+-----------+----------------------------------------------------------+
| IF_STATUS[f]         | [1:0]     | Interface state                                          |
+                      +-----------+----------------------------------------------------------+
|                      | [2]       | Bound                                                    |
+                      +-----------+----------------------------------------------------------+
|                      | [3]       | Fence                                                    |
+                      +-----------+----------------------------------------------------------+
|                      | [11:8]    | Bound stream, free while bit 2 is clear                  |
+                      +-----------+----------------------------------------------------------+
|                      | [12]      | ``scrub_req[f]``                                         |
+                      +-----------+----------------------------------------------------------+
|                      | [13]      | Waiting for quiescence                                   |
+                      +-----------+----------------------------------------------------------+
|                      | [14]      | Quiescent                                                |
+                      +-----------+----------------------------------------------------------+
|                      | [18:16]   | Cause of the last entry into ERROR                       |
+----------------------+-----------+----------------------------------------------------------+
| DISCARD_COUNT        | [31:0]    | Discard TLPs received on every stream, wraps             |
+----------------------+-----------+----------------------------------------------------------+

An IRQ_STATUS bit is set by its event and cleared by writing 1 to it. An
event in the same cycle as the clear keeps the bit set. IRQ_ENABLE resets to
zero. DISCARD_COUNT is cleared only by ``rst``.

The codes of the interface state, the failure cause of a stream and the cause
of ERROR are listed below.

======  ================  ===================  =====================================
Code    State             Stream failure       ERROR cause
======  ================  ===================  =====================================
0       CONFIG_UNLOCKED   none                 none
1       CONFIG_LOCKED     tag failure          locked-field write or bus change
2       RUN               counter mismatch     Initiate FLR while locked
3       ERROR             counter exhausted    its stream failed
4                         inactive stream      ``link_reset``
5                         invalid key          PF event (SR-IOV field, PF FLR)
6                                              FAIL command
======  ================  ===================  =====================================

The cause field keeps its value until the function leaves ERROR, and then
reads 0.

5.3 Key load
------------

Firmware writes KEY_DATA0 to 7 and the counter start, then writes KEY_CTL,
which starts the load. KEY_DATA0[7:0] is byte 0 of the AES-256 key. The key
data registers are cleared when the key store takes the key, and the counter
start registers keep their value.
The load takes at most 200 cycles from the KEY_CTL write to the valid bit.
KEY_STATUS bit 0 and STATUS bit 1 are set from the KEY_CTL write until the
load ends or the key store refuses it, and a refusal there sets KEY_STATUS
bit 1 at the edge at which bit 0 clears, so a poll never sees both bits clear
for a refused write.
The key's valid bit is cleared as the load starts and set, together with its
counter, when its last row is written. IRQ_STATUS bit 1 is then set.

A KEY_CTL write is refused, with KEY_STATUS bit 1 and IRQ_STATUS bit 2 set and
no key changed, in any of the cases below. Bit 1 of KEY_STATUS clears on the
next accepted KEY_CTL write.

- A load or a zeroization is in progress, or one is about to start.
- The stream number is STREAM_N or more, or the sub-stream is 3.
- ``link_reset`` is asserted.

5.4 Lock snapshot
-----------------

LOCK records every locked field of the function. SNAP_SEL selects a function
and a word, and SNAP_DATA returns the word after a few wait states. The eight
words are listed below. Words 4 to 7 hold the PF's SR-IOV fields as they were
when the function was locked. A word number above 7 or a function number of
FUNC_N or more reads zero, and every word of a function reads zero until its first LOCK after ``rst``.

======  ======================================================================
Word    Content
======  ======================================================================
0       [7:0] captured bus, [8] Memory Space Enable (the VF MSE for a VF),
        [9] Bus Master Enable, [31:16] lock generation set by this LOCK
1       [15:4] PCI_EXP_DEVCTL bits [15:4], [20:16] PCI_EXP_DEVCTL2 bits [4:0]
2       BAR0 low DW of the function, as PCI_BASE_ADDRESS_0 reads (a VF shows
        the base that VF BAR0 gives it, and the flag bits of VF BAR0 given
        in section 4.7)
3       BAR0 high DW of the function
4       PF's PCI_SRIOV_CTRL in [15:0], NumVFs in [31:16]
5       PF's PCI_SRIOV_SYS_PGSIZE
6       PF's VF BAR0 low DW
7       PF's VF BAR0 high DW (PCI_SRIOV_BAR + 4)
======  ======================================================================

6 Interfaces and streams
========================

6.1 Interface states
--------------------

Each function has one interface state machine. Firmware commands move it
between its states, and hardware events move it to ERROR. What each state
allows is listed below. Section 8 gives the full disposition.

================  ==============  =================  ================  =================
State             Binding         Host memory        Accelerator DMA   Completions to it
                                  requests
================  ==============  =================  ================  =================
CONFIG_UNLOCKED   none or one     clear only         allowed           same protection
                  stream                                               as the read
CONFIG_LOCKED     one stream      refused            refused           on its stream
RUN               one stream      its stream only    allowed           on its stream
ERROR             kept            refused            refused           dropped
================  ==============  =================  ================  =================

Every TLP that a bound function transmits leaves on its stream, and every TLP
of a function that is not bound leaves clear. The binding of a TLP is taken
when it is queued and checked again before its counter is assigned, and a TLP
whose binding no longer matches is discarded there.

6.2 Quiescence
--------------

A function is quiescent when all of the conditions below hold.

- It has no TLP in the transmit queues or the transmit pipeline other than
  completions of configuration requests.
- It has no read tag outstanding or orphaned.
- It has no received request other than a configuration read in the router,
  the receive pipeline, the receive buffers or the configuration space. A
  request counts from the cycle after the router's first stage takes it, and
  a configuration write until its completion is queued.
- It has no unfinished transaction on either AXI port.
- The MSI-X unit holds no table access, table completion, interrupt message
  or pending bit that can be sent (section 13.2) of it that has not yet
  entered the transmit queues. A pending bit of a masked vector does not
  count.

Configuration reads and the completions of configuration requests never
make a function busy. Here a configuration request is a clear CfgRd0 or
CfgWr0 that the function's configuration space serves (section 8.3). What
such a read returns does not depend on the interface state, and a
completion of a configuration request keeps its data when the binding of
its function changes while it is queued (section 9.4). The host can
therefore read the configuration space of a function at any rate while a
command waits for that function. A configuration write counts until it has
been applied and its completion is queued, because it must be filtered and
applied under one state.

LOCK, STOP and UNLOCK wait for quiescence. BIND and STREAM_OFF require it of
the functions they bind or unbind and fail otherwise. While a function waits,
its new requests are refused in both directions: DMA gets SLVERR, and host
memory requests are rejected as in section 8.1. IF_STATUS shows the wait in
bit 13.

LOCK, STOP and UNLOCK decide in one cycle that their function is quiescent,
and the new state takes effect for received requests two cycles later. The
router holds every request of the function other than a configuration read
before the write filter in the
decision cycle and the cycle after it, so a held request is decided under
the state that the command leaves. Configuration reads and completions are
not held. The hold
starts in the decision cycle, and only when the decision will be made in
it: the function has been quiescent with both blocks up for 3 cycles, for
STOP and UNLOCK with its scrub done, and in the cycle before the hold no
request of the function is in the router's first stage and none is taken
on ``s_msix``. Both also wait while a reset of the registers of any
function is still to be made by the configuration space (the end of a
function-level reset, or Initiate FLR of a function in ERROR as in section
7.2), because a reset of the PF also resets every VF. A
held request also holds the TLPs received behind it, so the hold of one
command stalls the receive stream for at most 2 cycles.

The decision is not made if the function is busy in the decision cycle all
the same, which an MSI-X request of the function taken on ``s_msix`` in that
cycle, or a DOE interrupt of the PF raised in it, can cause, nor when such
a reset becomes due in the cycle before. The
hold then ends after that one cycle and the command waits on.

6.3 Fences and scrub
--------------------

A fence is raised by ERROR, by a function-level reset and by STOP. From the
fence on, nothing of the function is released to AXI, its new DMA is refused,
and its R beats already under way carry zero data with SLVERR. Received
requests of the function that are in the receive buffers and not yet
released are purged. A purged non-posted request gets a CA completion and a
purged posted request is dropped. MMIO read data that returns after the fence
also becomes a CA completion. Completions received for the function are
dropped.

On ERROR and on a function-level reset, the function's queued requests
(memory requests, and later MSI-X writes and messages) are discarded before
counter assignment. A request whose counter is already assigned leaves as a
discard TLP (section 3.2), and a discarded MRd retires its tag. The other
read tags of the function are orphaned. An orphaned tag retires when its
remaining bytes have arrived, or one hold period after its timeout. Completions
of the function still leave, on its stream when it is bound. On STOP the
queued TLPs drain normally.

Once the fence is up, the purge is done and the function has no unfinished
AXI transaction, ``scrub_req`` is raised. Queued transmit TLPs and orphaned
read tags do not delay it, because an orphaned tag can wait for a completion
timeout and the hold period after it, and the accelerator state must not
outlive the fence by that long. The fence is lowered only when the
function leaves ERROR or when the function-level reset or STOP has finished.
A function-level reset of an unlocked function finishes without firmware once
the function is quiescent and its scrub is done. IRQ_STATUS bit 5 is set at
the end of every scrub.

When a configuration write causes ERROR or starts a function-level reset,
the fence is set no later than 4 cycles after the cycle in which the write's
last beat is accepted at ``s_rx``. This holds for a reset of a function in
CONFIG_UNLOCKED as well, because its fence is raised by the write filter and
not when the write is applied. The
transmitter reads the fence for each request in the cycle in which its first
beat would first be offered at ``m_tx``, and keeps that decision while the
beat is held. A stream request found fenced leaves as a discard TLP, and a
clear request found fenced is dropped instead of offered (section 9.4), so no
new request of the function is first offered at ``m_tx`` from 8 cycles after
that cycle on. A request already offered before then may still be taken later while
``m_tx_ready`` is low, because a held beat never changes.
Likewise, a W beat held at ``m_mmio`` keeps its data, strobe and last flag
when its function is fenced, and only the later beats of the write carry a
strobe of zero.

6.4 Commands
------------

Firmware writes CMD. One command runs at a time, and while it runs
CMD_STATUS bit 0 and STATUS bit 2 are set. A CMD write while a command runs
is ignored and sets the status field to BUSY (5) until the running command
ends. When a command ends, busy falls, its status replaces the status field,
and IRQ_STATUS bit 0 is set. The opcode field holds the opcode of the last
command accepted. A command whose precondition fails ends within a few
cycles and changes nothing. An undefined opcode ends with BAD_ARG, and so
does a function number of FUNC_N or more or a stream of STREAM_N or more in a
field that the command uses. NOP and ZEROIZE therefore ignore both fields,
and BIND takes a VF that does not exist. The checks of each command are made
in the order given below, after the range check, and the first that fails
gives the status (BAD_STATE before BAD_STREAM). The opcodes and status codes
are listed below.

======  ==========  =====================================================================
Code    Opcode      Action
======  ==========  =====================================================================
0x0     NOP         Ends with OK
0x1     BIND        Binds function f to stream s
0x2     LOCK        Locks function f
0x3     START       Moves function f from CONFIG_LOCKED to RUN
0x4     STOP        Returns function f from RUN or CONFIG_LOCKED to CONFIG_UNLOCKED
0x5     UNLOCK      Returns function f from ERROR or CONFIG_LOCKED to CONFIG_UNLOCKED
0x6     FAIL        Sends a bound function f to ERROR
0x8     STREAM_ON   Activates stream s
0x9     STREAM_OFF  Tears down stream s
0xA     KEYSET      Selects transmit key set k of stream s
0xB     ZEROIZE     Zeroizes every key of both directions
======  ==========  =====================================================================

======  ===========  ============================================================
Code    Status       Meaning
======  ===========  ============================================================
0x0     OK           Done
0x1     BAD_STATE    The function or a function of the stream is in the wrong
                     state
0x2     BAD_ARG      Function, stream or opcode out of range
0x3     BAD_STREAM   The stream is not active or has failed
0x4     KEY_INVALID  A required key is not valid
0x5     BUSY         A command is running
======  ===========  ============================================================

The preconditions and effects of each command are given below. A command that
waits ends with BAD_STATE when its function enters ERROR or starts a
function-level reset while it waits, and the function keeps that state.

BIND f s
   f must be in CONFIG_UNLOCKED, with no stream assigned, not fenced and
   quiescent (else BAD_STATE), and s must be active and not failed (else
   BAD_STREAM). s is assigned to f at once. f stays in CONFIG_UNLOCKED and is
   not yet bound, so its traffic stays clear. BIND does not wait, so firmware
   retries it when f is busy.

LOCK f
   f must be in CONFIG_UNLOCKED, with a stream assigned and not fenced (else
   BAD_STATE), and its stream must not have failed (else BAD_STREAM). The
   command waits for quiescence, moves f to CONFIG_LOCKED, increments the
   lock generation and takes the snapshot of section 5.4. The binding takes
   effect with the state, so every read that f issued before it was clear
   and has retired. The configuration space takes the snapshot ahead of every
   configuration request that it has not yet started, after any reset that it
   is running or has pending, and LOCK ends once the snapshot is taken, with
   OK even if f has entered ERROR in between. With the transmit side taking
   every beat and no reset running, LOCK of a function that stays quiescent
   ends within 32 cycles of the cycle in which its CMD write is accepted,
   whatever configuration requests the other functions receive and however
   often the host reads the configuration space of f.

START f
   f must be in CONFIG_LOCKED (else BAD_STATE). f moves to RUN at once.

STOP f
   f must be in RUN or CONFIG_LOCKED (else BAD_STATE). The fence is raised
   and queued TLPs drain. When f is quiescent and its scrub is done, the
   binding and the stream assignment end, the fence is lowered and f moves
   to CONFIG_UNLOCKED.

UNLOCK f
   f must be in ERROR or CONFIG_LOCKED (else BAD_STATE). From CONFIG_LOCKED it
   acts as STOP. From ERROR it waits until f is quiescent, its orphaned tags
   have retired and its scrub is done, then ends the binding and the stream
   assignment, lowers the fence and moves f to CONFIG_UNLOCKED. After STOP
   or UNLOCK, f needs a new BIND before LOCK.

FAIL f
   f must be bound or in ERROR (else BAD_STATE). f moves to ERROR with cause
   6. A function already in ERROR is left as it is and the command ends with
   OK.

STREAM_ON s
   s must be inactive (else BAD_STATE), and key set 0 of all three
   sub-streams must be valid in both directions (else KEY_INVALID). s becomes
   active with transmit key set 0.

STREAM_OFF s
   No function bound to s may be in CONFIG_LOCKED or RUN, and every function
   bound to s in CONFIG_UNLOCKED must be quiescent (else BAD_STATE). The
   bindings of the functions bound to s end at once. The functions in ERROR
   keep ERROR and their fences. Their queued completions leave clear as CA
   completions without data, except completions of configuration requests,
   which leave clear with their data (section 9.4), and their queued
   requests are discarded. s is
   cleared (inactive, not failed, key set 0), and its 12 keys are zeroized,
   which also resets their counters. The command ends as the zeroization
   starts, after any zeroization already running. STATUS bit 0 shows the
   zeroization, and IRQ_STATUS bit 6 is set when it has finished.

KEYSET s k
   s must be active and not failed (else BAD_STREAM), and the three transmit
   keys of set k must be valid (else KEY_INVALID). The transmit key set of s
   becomes k for every TLP of s that gets its counter after the command ends.

ZEROIZE
   Every key of both directions is zeroized. The command ends as the
   zeroization starts, as for STREAM_OFF. Active streams stay active, so the
   next TLP of each finds an invalid key and fails it (sections 8.4 and 9.4).

6.5 Streams
-----------

A stream fails on a tag failure, a counter mismatch, an exhausted counter or
a TLP that names an invalid key, on either side. STREAM_STATUS shows the
failure and its cause, and IRQ_STATUS bit 4 is set. Every function bound to
the stream goes to ERROR in the same cycle, with cause 3. Later TLPs of a
failed stream are dropped in both directions until firmware tears the stream
down with STREAM_OFF and activates it again with new keys.

7 Write filter
==============

7.1 Rules
---------

A host configuration write to a function in CONFIG_UNLOCKED is applied
normally. A write to a function in CONFIG_LOCKED or RUN is filtered field by
field, and a function in ERROR is filtered in the same way. Each field is
allowed, ignored or error class. The decision uses the write data and the byte
enables, as listed below.

- Allowed bits are merged into the register.
- Ignored bits are masked and change nothing.
- An error-class field sends the function to ERROR with cause 1 only if the
  write would change its value. Initiate FLR is error class only when written 1.
- A write that sends its own function to ERROR changes nothing at all, and
  neither does an error-class write to a function already in ERROR, its
  allowed fields included.
- Read-only bits are always ignored, and a write that matches the current
  value of an error-class field is harmless.

Every write completes with Successful Completion, whatever the decision.
Configuration requests are always clear, so the write data is in clear in the
header's beat, and the decision is taken in the first cycle of the router.

7.2 Fields of a function
------------------------

The decision of each field while its function is locked or in ERROR is given
below for the PF and for a VF. Offsets are from pci_regs.h with the
capability offsets of section 4.3.

================================  ========  ======================  ======================
Field                             Offset    PF                      VF
================================  ========  ======================  ======================
PCI_VENDOR_ID, PCI_DEVICE_ID      0x00      ignore                  ignore
PCI_COMMAND_MEMORY                0x04      error                   ignore (read-only)
PCI_COMMAND_MASTER                0x04      error                   error
PCI_COMMAND_PARITY, SERR, INTX    0x04      allow                   ignore (read-only)
PCI_COMMAND other bits            0x04      ignore (read-only)      ignore (read-only)
PCI_STATUS (W1C)                  0x06      allow                   allow
PCI_CLASS_REVISION                0x08      ignore                  ignore
PCI_CACHE_LINE_SIZE               0x0C      ignore                  ignore
LATENCY_TIMER, HEADER, BIST       0x0D      ignore                  ignore
PCI_BASE_ADDRESS_0, 1             0x10      error                   ignore (read-only)
PCI_BASE_ADDRESS_2 to 5           0x18      ignore                  ignore
CARDBUS_CIS, SUBSYSTEM            0x28      ignore                  ignore
PCI_ROM_ADDRESS                   0x30      ignore                  ignore
PCI_CAPABILITY_LIST               0x34      ignore                  ignore
PCI_INTERRUPT_LINE, PIN           0x3C      ignore                  ignore
PCI_EXP_FLAGS, DEVCAP             0x42      ignore                  ignore
DEVCTL CERE, NFERE, FERE, URRE    0x48      allow                   allow
DEVCTL RELAX_EN, PAYLOAD          0x48      error                   error
DEVCTL EXT_TAG, NOSNOOP_EN        0x48      error                   error
DEVCTL READRQ                     0x48      error                   error
DEVCTL PHANTOM, AUX_PME           0x48      error                   error
DEVCTL BCR_FLR (Initiate FLR)     0x48      error when written 1    error when written 1
PCI_EXP_DEVSTA (W1C)              0x4A      allow                   allow
PCI_EXP_LNKCAP                    0x4C      ignore                  ignore
PCI_EXP_LNKCTL                    0x50      allow                   ignore (read-only)
PCI_EXP_LNKSTA                    0x52      ignore                  ignore
Slot, root, DEVCAP2               0x54      ignore                  ignore
DEVCTL2 COMP_TIMEOUT, TMOUT_DIS    0x68      error                   error
DEVCTL2 other bits                0x68      ignore                  ignore
DEVSTA2 to the end of the cap     0x6A      ignore                  ignore
PCI_MSIX_FLAGS ENABLE, MASKALL    0x82      allow                   allow
PCI_MSIX_FLAGS QSIZE              0x82      ignore                  ignore
PCI_MSIX_TABLE, PCI_MSIX_PBA      0x84      ignore                  ignore
Security capability               0x90      ignore                  ignore
AER capability                    0x100     allow                   allow
SR-IOV governing fields           0x148     see section 7.3         absent
SR-IOV other fields               0x140     ignore                  absent
DOE capability                    0x180     allow                   absent
Unused offsets                    any       ignore                  ignore
================================  ========  ======================  ======================

The AER status, mask and severity registers belong to the host's error
handling and lock nothing, and the other AER registers are read-only in the
error unit. The DOE mailbox must work while the PF is locked, because the SPDM
and TDISP messages pass through it. Writes to both capabilities are therefore
allowed in every state.

Initiate FLR written 1 to a locked function is not performed. The function
goes to ERROR with cause 2, also when the write changes another error-class
field, and its fence acts. Written 1 to a function in CONFIG_UNLOCKED, it
starts a function-level reset (section 11.3). Written 1 to a function in
ERROR, it resets the function's configuration registers and leaves ERROR, the
fence and the binding as they are, so the function still leaves ERROR only
through UNLOCK and its scrub. For the PF in ERROR the reset
also clears VF Enable and resets every VF as described in section 7.3.

7.3 Fields shared by several functions
--------------------------------------

The SR-IOV fields that govern the VFs are VF Enable, VF MSE and ARI
(PCI_SRIOV_CTRL), NumVFs (PCI_SRIOV_NUM_VF), System Page Size
(PCI_SRIOV_SYS_PGSIZE) and VF BAR0 and BAR1 (PCI_SRIOV_BAR and the next DW).
A write that would change one of them is decided by the table below, where a
function counts as locked in CONFIG_LOCKED, RUN and ERROR.

==============================  =============================================================
Functions locked                Outcome
==============================  =============================================================
Any VF                          The write has no effect. Every VF in CONFIG_LOCKED or RUN
                                goes to ERROR with cause 5, all fences in the same cycle.
                                The PF goes to ERROR with cause 1 only if it is in
                                CONFIG_LOCKED or RUN itself
Only the PF                     The write has no effect and the PF goes to ERROR, cause 1
None                            The write is applied
==============================  =============================================================

The captured bus number is shared by every function, and its value after a
reset counts as captured. A Type 0 configuration write whose bus number
differs from the captured one, while any function is in CONFIG_LOCKED, RUN
or ERROR, is not captured, and every function in CONFIG_LOCKED or RUN goes to
ERROR with cause 1 in the same cycle. Such a write changes nothing, whatever
its target function.

A write is decided when it is routed and decided again by the lock state when
it is applied, so a field that was locked in between is never changed. A write
that the second decision stops raises no further ERROR.

An event that resets the governing fields acts on the VFs before it resets
them. Initiate FLR written 1 to the PF sends every VF in CONFIG_LOCKED or RUN
to ERROR with cause 5, whether or not the PF itself is locked. When the PF is
unlocked its reset then clears VF Enable and so resets every VF (section
4.7). While a PF reset is pending, LOCK of a VF ends with BAD_STATE, and when
a PF reset or a VF Enable clear takes effect, every VF in CONFIG_LOCKED or RUN
goes to ERROR with cause 5 in the same cycle. In that cycle the stream
assignment of every VF ends, as on ``link_reset``, because a VF that is reset
must not keep a stream. The VFs in ERROR keep ERROR and their fences, their
queued completions leave clear as CA completions without data (completions
of configuration requests with their data, section 9.4), and their queued
requests are discarded. They return to CONFIG_UNLOCKED through UNLOCK.
``link_reset`` is covered in section 11.2.

8 Receive disposition
=====================

8.1 Memory requests
-------------------

A memory request is routed to a function by the address of its first DW.
It hits the PF when it falls in the PF's BAR0 and Memory Space Enable is set.
It hits VF n when VF Enable and VF MSE are set and the index (address - VF
BAR0) >> 16 is below NumVFs, with n = index + 1. A request that hits no
function gets UR when non-posted, and is dropped and logged when posted. A
request in the MSI-X region of section 4.5 is routed as any other, and the
MSI-X unit serves the table and PBA offsets of it (section 13.1).

A request that hits function f is delivered or rejected by the state of f
and the protection of the request (clear, or the stream named in its prefix),
as the table below gives. Rejected means a UR completion for a non-posted
request, and dropped and logged for a posted one.

==========================  =============  ================  ================
State of f                  Clear          f's own stream    Another stream
==========================  =============  ================  ================
CONFIG_UNLOCKED             deliver        reject            reject
CONFIG_LOCKED               reject         reject            reject
RUN                         reject         deliver           reject
ERROR                       reject         reject            reject
Fenced or waiting           reject         reject            reject
==========================  =============  ================  ================

A delivered request still passes the stream checks of section 8.4 before it
is released. A posted write whose payload exceeds the Max Payload Size of f
is dropped and logged as a malformed TLP (section 8.5). A non-posted request
may get its UR completion before its own tag has been checked.

8.2 Completions
---------------

A completion is looked up by its tag. It is accepted only when all of the
conditions below hold. Otherwise it is dropped and logged as an unexpected
completion.

- The tag is outstanding (not free and not orphaned), and its MRd has been
  accepted by the transmit queue.
- The requester ID names the function that owns the tag. The bus is not
  compared.
- Its protection equals the protection its MRd left with (clear, or the same
  stream).
- The rows of the read slot that it writes are not claimed by an earlier
  completion.
- Its byte count and lower address agree with the bytes the tag still
  expects. This is asked only of a Successful Completion that is not
  poisoned, because no other completion writes data into the slot.

The root port splits a read only at its read completion boundary of 64
bytes. A Successful Completion that names an outstanding tag of its function
with the expected protection, byte count and lower address, but leaves bytes
to follow and does not end on a 64-byte boundary, breaks that rule. It is
dropped and logged as an unexpected completion, and its read fails at once.
Its bytes count as arrived.

An accepted completion claims its rows. Its data is written into the slot,
and the rows become valid when its tag verifies. A completion whose tag fails
fails its read, and its bytes count as arrived. Its status and poison bit are
not acted on, because a TLP that fails its tag may carry any header, so a UR,
CA or CRS completion whose tag fails does not end its read. An accepted
poisoned completion fails its read, and its bytes count as arrived when its
byte count and lower address agree with the bytes the tag still expects. An
accepted completion with a status other than Successful Completion fails its
read and ends it, whatever its byte count and lower address, because no
completion follows such a status. A reserved status is handled as UR. A
completion with Configuration Request Retry Status (CRS) is an unexpected
completion, because CRS answers only configuration requests and this block
sends none. When it names a read it still fails and ends that read, whatever
its byte count and lower address.

A completion names a read when its tag is outstanding, its requester ID names
the function that owns the tag and its protection equals the protection of
the read's MRd. A completion that names no read leaves every read as it was,
whatever its status. A CRS completion for a stream read that arrives in the
clear or on another stream is therefore only logged as unexpected, and the
read finishes with the completions that the host still owes. A completion on
another stream passes the stream checks of that stream and moves its counter.

A tag retires when every byte of its read has arrived and its R beats have
left on ``s_dma``. A read that has failed keeps its tag on the same terms.
The completions that arrive for it after the failure are dropped without
logging. Each of them that carries data, no more than the bytes the tag still
expects, with a byte count and lower address that agree with those bytes,
counts toward the retirement wherever it ends, and the others do not count.
A completion without data brings no bytes, so it counts toward the
retirement only by ending the read with its status. One with a status other than
Successful Completion, CRS included, ends the read whatever its byte count and
lower address, once it passes its stream checks. The tag therefore retires as
soon as its last expected byte has arrived, or its last R beat has left when
that is later. A read ended by a status other than Successful Completion
expects no more bytes and retires once its R beats have left. When the
completion timeout expires before the last expected byte arrives, the tag is
orphaned and held as after any timeout. A failed read ends on AXI with
SLVERR and zero data, whenever its tag retires.

The completions of a function in ERROR or fenced, and completions for a tag
orphaned by a fence, are dropped without logging, and their bytes count
toward the retirement of the tag. A completion that directly follows a
configuration write which sends its function to ERROR is held for one cycle
by the router, so that it meets the fence and is treated the same way. A
completion for a tag orphaned by a timeout is dropped and logged as
unexpected.

A completion that a failed stream drops (section 8.4) counts toward the
retirement of its tag in the same way, when it names an outstanding tag of
its function with the read's protection and its byte count and lower address
agree with the bytes the tag still expects. This holds also when it was
looked up before the failure and its verdict comes after it. Its status is
not verified, so it never ends the read. An UNLOCK after
a stream failure therefore waits only for the completions that the host
still owes, and for a completion timeout only when the host sends none of
them.

A completion timeout is logged in the function that issued the read, with a
header of zero, at most TAG_N cycles after the read ends with SLVERR. A read
that had already failed for another reason logs no timeout.

8.3 Other TLPs
--------------

The disposition of the other TLP types does not depend on the interface
state. It is listed below.

====================================  ===============================================
TLP                                   Disposition
====================================  ===============================================
CfgRd0, CfgWr0, clear                 To the configuration space of the function,
                                      with the write filter (section 7)
CfgRd0, CfgWr0 with a stream prefix   UR. The prefix is not checked and no counter
                                      moves
CfgRd1, CfgWr1                        UR
IO requests, MRdLk, atomic ops        UR
Vendor-defined message type 1         Dropped silently
Other messages                        Dropped and logged as UR
Poisoned memory write                 Dropped and logged
Poisoned non-posted request           UR
CplLk, CplDLk                         Dropped and logged as unexpected completion
                                      of the function its requester ID names
Malformed TLP                         Dropped and logged
====================================  ===============================================

An MRdLk or an atomic op targets the function whose BAR it hits by the rules
of section 8.1, whatever the state of that function, and targets the PF when
it hits none. That function logs its error and completes it. An I/O request
targets the PF, because no function has an I/O BAR. In the UR completion of
section 9.2 an MRdLk counts as a memory read.

A TLP is malformed when its Fmt and Type are reserved, its Length disagrees
with its framing, its payload exceeds 256 bytes, a memory request crosses a
4 KiB boundary, its prefix is not a valid stream prefix (first byte not 0x9E,
bits [11:0] not zero, sub-stream 3 or not the sub-stream of its type), or
it carries a TLP digest. A stream TLP that is malformed by this list moves
no counter. A posted write over its function's Max Payload Size (section 8.1)
is a routing disposition, so as a stream TLP it moves the receive counter
(sections 3.3 and 8.4).

8.4 Stream checks
-----------------

Every stream TLP other than a configuration request is checked in the order
below, whatever its routing disposition.

#. A stream number of STREAM_N or more, or an inactive stream, drops the TLP
   and logs it. A failed stream drops the TLP.
#. A key that is not valid drops the TLP and fails the stream (cause 5).
#. A counter other than the expected one drops the TLP and fails the stream
   (cause 2), and so does a counter on an exhausted sub-stream (cause 3).
#. The TLP is decrypted. A tag that does not match drops the TLP and fails the
   stream (cause 1). No byte of such a TLP reaches AXI.
#. A TLP with the discard bit set is counted in DISCARD_COUNT and dropped.
   It produces no completion.
#. Otherwise the TLP takes its routing disposition.

The expected counter advances when a TLP passes the counter check and its
frame ends well formed, before its tag verdict, and two TLPs of one sub-stream and key set may pass the check in
consecutive cycles. A replay of a TLP in the cycle after the original
therefore fails its counter check. A TLP with the right counter and a bad tag
still advances the counter, but its tag failure fails the stream, which stays
failed until firmware tears it down, so the advanced value is never used.

Clear TLPs take the same buffers and keep their order with stream TLPs.

8.5 Error logging
-----------------

Each receive error is reported to the MSI-X and error unit (section 13.4) in
the function that the TLP targets, or in the PF when no function is known.
A VF that does not exist (VF Enable clear, or its number above NumVFs) is not
a known function, so its errors are logged in the PF. This holds for the
errors of every unit in the table below. The parser knows no target
function, so it reports every malformed TLP in the PF.
The errors, the unit that reports each one and the AER status bit it sets are
listed below.

============================================================  =====================  ======================
Error                                                         Reported by            AER status bit
============================================================  =====================  ======================
Malformed TLP (section 8.3)                                   Parser                 PCI_ERR_UNC_MALF_TLP
Posted write over the Max Payload Size of its function        Router                 PCI_ERR_UNC_MALF_TLP
Request rejected or unsupported (UR sent or posted dropped)   Router                 PCI_ERR_UNC_UNSUP
Message other than vendor-defined type 1                      Router                 PCI_ERR_UNC_UNSUP
Unexpected completion, CplLk or CplDLk                        Router                 PCI_ERR_UNC_UNX_COMP
Poisoned clear TLP                                            Router                 PCI_ERR_UNC_POISON_TLP
Poisoned stream TLP whose tag verifies                        Receive stream engine  PCI_ERR_UNC_POISON_TLP
Stream failure, or a TLP on an inactive or absent stream      Receive stream engine  PCI_ERR_UNC_IDE_CHECK
CA completion sent                                            MSI-X unit             PCI_ERR_UNC_COMP_ABORT
MMIO write with an error response                             MMIO master            PCI_ERR_UNC_COMP_ABORT
MMIO read ended by DECERR (UR sent)                           MMIO master            PCI_ERR_UNC_UNSUP
Completion timeout                                            DMA unit               PCI_ERR_UNC_COMP_TIME
============================================================  =====================  ======================

A completion received with UR or CA status is reported as well, by the
router for a clear completion that section 8.2 accepts, and by the receive
stream engine for a stream completion that section 8.2 accepts and whose tag
verifies. It sets REC_MASTER_ABORT or REC_TARGET_ABORT (section 13.4) and is
not an AER error. A completion with CRS status that names a read (section
8.2) is reported by the same unit as an unexpected completion, whatever its
byte count and lower address. The router never sends a CA completion.

The header is logged in header log order (section 13.3), without the stream
prefix. DW 3 of a 3 DW header logs as zero.

The rules below decide which errors a TLP reports.

- A TLP that ends malformed is reported by the parser alone.
- A poisoned request is reported as a poisoned TLP and not as an unsupported
  request, although a non-posted one gets a UR completion and a posted one is
  dropped. An accepted poisoned completion is reported as poisoned rather
  than by its status.
- The poison bit and the completion status of a stream TLP are reported only
  after its tag verifies, because a TLP that fails its tag may carry any
  header. The routing errors of a stream TLP (unsupported request,
  unexpected completion, payload over the Max Payload Size) are reported at
  once, as its UR completion may leave before its tag is checked (section
  8.1). The router marks each stream completion whose poison bit and status
  the receive stream engine is to report, which are those that match an
  outstanding tag of a function that is not fenced.
- A stream failure is reported once, with the TLP that caused it. Later TLPs
  dropped on the failed stream are not reported. Every TLP on an inactive
  stream, or on a stream number of STREAM_N or more, is reported.
- Completions dropped without logging by section 8.2 report nothing.
- A configuration request with a stream prefix reports an unsupported
  request only, because it skips the stream checks.

Each unit reports at most one error per lane and cycle. The parser has one
lane, and when two TLPs of one beat end malformed only the first is
reported. The router has one lane per segment and reports a TLP in the cycle
after its last beat leaves the router, on the lane of the segment in which it
ends, so it never loses a report. The receive stream engine reports at the
verdict of each TLP, which takes one TLP per cycle, and a TLP with several
errors reports the first of IDE check, poisoned TLP and completion status.

A fenced function logs its errors but sends no error message.

9 Transmit path
===============

9.1 Requests
------------

DMA writes become MWr TLPs and DMA reads become MRd TLPs (section 2.7). A
request uses a 3 DW header when its address is below 4 GiB and a 4 DW header
otherwise. The requester ID is the function's routing ID, TC and Attr are
zero, and EP and TD are clear. Byte enables are all ones, with Last DW BE
zero for a 1 DW TLP. An MRd carries its read tag, which takes any value below
TAG_N, and an MWr carries tag 0.

The MSI-X unit adds two kinds of posted request, the interrupt MWr of a
function (section 13.2) and the error message, which is a TLP of the PF
(section 13.4). Both are queued with the binding of their function like a
DMA write.

9.2 Completions
---------------

The completions that the block sends are listed below. Every one carries the
requester ID, tag, TC and Attr of its request. Its completer ID is the
request's routing ID (bus and function) for a UR completion of a
configuration request, and otherwise that of the function that completes it
(the PF when no function is known).

======================  =========================================================
Completion              Content
======================  =========================================================
Configuration read      CplD, 1 DW, Successful Completion
Configuration write     Cpl, Successful Completion
MMIO read               CplD per 64-byte aligned block in address order, byte count
                        and lower address per the PCIe rules
MSI-X table, PBA read   CplD of 1 or 2 DW, Successful Completion (section 13.1)
UR, CA                  Cpl without data. For a memory read, byte count is that
                        of the request's length and byte enables (1 for one DW
                        with no byte enabled) and lower address is bits [6:0] of
                        the address of its first enabled byte (the DW address
                        when no byte is enabled), else byte count 4 and lower
                        address 0. When earlier blocks of the read were
                        completed, byte count is the bytes still owed and lower
                        address is that of the failing block
======================  =========================================================

9.3 Arbitration and credits
---------------------------

Transmit TLPs wait in three queues, posted, non-posted and completion, each in
arrival order across all functions. A non-posted request or a completion
never passes an older posted TLP. Posted TLPs may pass the others, and the
order between the non-posted and the completion queues is free. A queue is
served only when the credits of its head TLP are available (section 2.5), so
a head that waits for credits blocks its own queue. Up to two TLPs leave per
beat in the large build.

TLPs are packed into beats in the order in which the stream stage passes them
on. The stage's descriptor queue has two banks that take alternate TLPs, so
the packer sees the next two TLPs at once, and a TLP that starts and ends in
segment 0 can be followed by the next one in segment 1 of the same beat. The
packer reads at most one payload row per beat. The TLP in segment 1 therefore
starts in that beat only if it has no payload or the TLP ending in segment 0
reads no row in that beat, so two TLPs that both carry payload in their first
beat (a 1 DW MWr and a CplD, for example) leave in consecutive beats. A beat
holds at most one tag, so a stream TLP whose tag would start in segment 1
does not follow a stream TLP that ends in segment 0.

Each queue takes its sources in turn. The posted queue has two sources (DMA
writes and the MSI-X unit) and the completion queue has four (configuration,
router, MMIO and MSI-X completions). A source that offers a TLP is taken
before any other source of the same queue is taken a second time.

9.4 Protection and discard
--------------------------

Every TLP of a bound function leaves on its stream with the sub-stream of its
type and the key set and counter that it took when it was first offered to
the GCM (section 3.4), and the tag is appended. A TLP of an unbound function leaves clear. The binding recorded
with each queued TLP is compared with the function's binding before counter
assignment. A request that no longer matches is discarded, and a completion
that no longer matches leaves clear as a CA completion without data, except
a completion of a configuration request, which leaves clear with its data.
A key-set switch
takes effect at the next TLP of the stream with no lost cycle.

A request of a fenced function (ERROR or function-level reset) is discarded
before counter assignment. One whose counter is already assigned, and whose
first beat is offered at ``m_tx`` after the fence is up, leaves with the
discard bit set and its tag XOR H. A clear request has no discard bit, so one
that passed counter assignment before the fence rose and finds the fence up
when its first beat would first be offered is dropped at the transmit port. Its beats are not offered, its credits are returned and an MRd
retires its tag. A beat that also carries another TLP is offered with the
``sop`` and ``eop`` of the dropped TLP's segments low, so its segment 0 can be
unused while a TLP starts in segment 1. A TLP of a failed stream is
dropped, and a TLP whose key is invalid in the cycle in which it would first
be offered to the GCM is not sent and fails its stream with cause 5. Every MRd that is discarded,
dropped or sent as a discard TLP retires its tag at once. The transmitter
never sends a counter value twice for one key, and refuses to send rather
than reuse one.

10 Ordering and collisions
==========================

10.1 Receive ordering
---------------------

Posted writes go to the MMIO master in arrival order, all with one AXI ID.
A read is issued only after the B responses of every posted write received
before it have returned. Posted writes are never blocked by pending reads,
and received completions are never blocked by pending reads.

A received completion without Relaxed Ordering never passes an earlier posted
write. Each such completion records the number of posted writes received
before it, and its read data is released on ``s_dma`` only after the B
responses of those writes have returned. A posted write of a fenced function
that is dropped counts as finished. A completion with Relaxed Ordering set is
released as soon as its read is complete. A read is released only when every
completion of it may be, so a later completion with Relaxed Ordering set does
not lift the wait of an earlier one without it.

10.2 Transmit ordering
----------------------

The queue rules of section 9.3 apply. The MWr TLPs of one DMA write burst
leave in address order, and so do the MRd TLPs of one read burst. A DMA write
whose B response has returned is queued ahead of every later request, so a
later read of the same host address returns the written data.

10.3 Collisions
---------------

The outcome of each case in which two requests meet on one address or one
resource is given below. Where the outcome is stated as free, the model must
accept every listed outcome.

A locked-field write and trusted traffic to one function in the same beat
   Link order decides. A request after the write in link order sees ERROR and
   is rejected (UR, or dropped and logged). A request before it is delivered
   by the router, but the fence is set within 3 cycles and no request is
   released earlier than 4 cycles after its last beat, so it is purged (CA,
   or dropped). Nothing of either reaches AXI.

A firmware command and a TLP of that function in the same cycle
   Each TLP and each AXI request is handled wholly under one state. In the
   router and the transmit stream stage, a TLP that meets a state change in
   the same cycle is handled under the old state. At the ports, a TLP whose
   header beat is accepted after CMD_STATUS busy has fallen sees the new state,
   one whose last beat was accepted before the CMD write sees the old state,
   and for a TLP in between the outcome is free. The protection of the
   completion of a configuration request is the exception, and the entry on
   configuration reads below gives it.

A key-set switch and the tail of an old-key TLP in one beat
   Each TLP keeps the key set named when its counter was assigned. On
   transmit the TLP in flight finishes with the old set and the next one,
   even in the same beat, uses the new set. On receive each TLP is checked
   with the key set named in its prefix. No TLP is dropped and the switch
   costs no cycle.

A completion for an orphaned tag
   The completion is dropped, and logged as unexpected only when the tag was
   orphaned by a timeout. No byte reaches AXI and no row is written. The tag
   is never reused before it retires, so the completion cannot reach the
   slot of a later read.

A key load while the stream carries traffic
   TLPs that entered the GCM datapath before the load started finish with the
   old key. A TLP that needs the key after that, received or transmitted,
   finds it invalid and fails the stream. Firmware therefore loads only keys
   of the key set not in use and then switches with KEYSET.

Two completions to the same rows
   The first in link order claims the rows. The second is dropped as
   unexpected, also when it is in the same beat. If the first then fails its
   tag, its read fails with SLVERR and its stream fails.

A DMA read and a posted write to the same host address
   If the AR is accepted after the B response of the write, the MRd leaves
   behind the MWr and the read returns the written data. Otherwise the order
   of the two is free.

An MMIO read and a posted write to the same accelerator address
   A read that arrives after the write is issued after the write's B response
   and returns the written data. A read that arrives before the write may
   return either value.

A configuration read and LOCK, STOP or UNLOCK of its function
   The read is never held and returns the register's value when the
   configuration space serves it. Its completion leaves under the binding
   recorded when it was queued, or clear when that binding has changed by
   the time the completion is offered for transmission (section 9.4). When
   the command's change of binding falls between the read's last beat at
   ``s_rx`` and its completion's first beat at ``m_tx``, whether the
   completion leaves clear or on the stream is free. Either way it carries
   its data and Successful Completion status.

A configuration write and LOCK, STOP or UNLOCK of its function
   A write that the router takes before it holds the function's requests
   (section 6.2) is filtered as unlocked, applied before the snapshot is
   taken and recorded in it. A later write is held until the function is
   CONFIG_LOCKED and is filtered as locked. A write that meets STOP or
   UNLOCK is filtered under the old state and applied before the function
   returns to CONFIG_UNLOCKED, or is held and filtered as unlocked.

A fence and a DMA write burst in progress
   The burst accepts all its W beats. Its TLPs that were queued are discarded
   as queued requests. Its B response is OKAY or SLVERR, which is free.

11 Resets
=========

11.1 rst
--------

``rst`` returns the whole block to its reset state. While it is asserted
every ready and valid output and every credit return is low, ``scrub_req``
and ``irq`` are low, and no port accepts a transfer. The partners on the AXI,
APB and link ports must be reset at the same time, because transfers in
flight are lost. The controller must restart flow control as after a link
reset.

After ``rst`` every function is in CONFIG_UNLOCKED, unbound and unfenced,
every stream is inactive, the configuration space holds its reset values,
the bus number is zero, and IRQ_STATUS, IRQ_ENABLE and DISCARD_COUNT are zero.
Every key is then zeroized. While that runs, STATUS bit 0 and KEY_STATUS bit 2
are set, key loads are refused and STREAM_ON ends with KEY_INVALID. It ends
within 4,096 cycles and sets IRQ_STATUS bit 6.

11.2 link_reset
---------------

``link_reset`` leaves the APB port working and keeps IRQ_ENABLE,
DISCARD_COUNT, the lock snapshots and the lock generations. When it is
asserted, every function in CONFIG_LOCKED or RUN goes to
ERROR with cause 4, every stream is torn down as by STREAM_OFF without waiting
(its keys are zeroized, every binding ends at once, and the functions in
ERROR keep ERROR and their fences), and IRQ_STATUS bit 7 is set. The configuration space of every
function returns to its reset values. TLPs in the receive buffers and the
transmit queues are discarded, and outstanding reads end at once with SLVERR
on ``s_dma`` and retire their tags.

While ``link_reset`` is asserted, ``s_rx_ready``, ``m_tx_valid`` and the
credit returns are low, new DMA requests get SLVERR, no new MMIO
transaction starts, and key loads are refused. The zeroization of every key
starts in its first cycle and runs while it is held, so it ends within the
bound of section 12.1 however long ``link_reset`` lasts. MMIO transactions
already started finish on AXI and their responses are discarded. An AW or AR
burst offered before ``link_reset`` is asserted stays offered until it is
taken, and no other burst is offered while it is asserted. Scrub handshakes
continue.

In the receive path ``link_reset`` discards, from its first cycle, every TLP
and every part of a TLP held in the parser, the router, the receive stream
engine and the receive GCM. That is the open TLP on ``s_rx``, the headers,
side records and end records waiting for a verdict, the verdicts and
completion verdicts not yet given, the posted and non-posted buffers, the
pending credit returns, and in the GCM the descriptors, the round keys and
hash key powers read for them, the keystream, the partial GHASH blocks and
accumulators and the tags not yet taken. A TLP cut off this way is
discarded whole, like the TLPs in the receive buffers, and its credits are
not returned (section 2.4). Every key is zeroized, so a stream TLP is
received again only once firmware has loaded its key, which sets its
expected counter to the start value (section 3.3). A ``link_reset`` of one
cycle clears exactly as much as a longer one.

``s_rx_ready`` may be high again from the first cycle in which
``link_reset`` is low, and a TLP taken on ``s_rx`` in that cycle or later is
received as after ``rst``: its checks, its decryption and its tag depend only
on its own beats and its key, never on a TLP that ``link_reset`` cut off.

11.3 Function-level reset
-------------------------

Initiate FLR written 1 to a function in CONFIG_UNLOCKED resets that function
alone. It is fenced within the bound of section 6.3, its queued requests are
discarded, its read tags are orphaned, and its scrub runs as in section 6.3.
The reset finishes when the write has been applied, the function is quiescent
and its scrub is done, so the reset values replace every field that the same
write set. Its configuration registers
then return to their reset values, an assigned stream is unassigned, and
the fence is lowered. Until then configuration reads return the old values,
and the fence refuses its memory requests and its DMA. Other functions are not affected, except that a reset of the
PF clears VF Enable and so resets every VF, after sending every locked VF to
ERROR, and ends the stream assignment of every VF (section 7.3). IF_STATUS
shows the fence until the reset finishes.

11.4 First access after a reset
-------------------------------

A port may keep its ready low for a few cycles after a reset ends. A transfer
offered in the first cycle after the end of a reset is then held by the
partner and never lost. The first APB access after ``rst`` sees the reset
values. The first configuration read after ``link_reset``, or after a
function-level reset has finished, sees the reset values, the first memory request gets UR until Memory
Space is enabled again, and the first DMA request gets SLVERR until Bus Master
is enabled again. The first TLP sent after ``link_reset`` is gated by credit
limits counted from zero.

12 Numbers and performance
==========================

12.1 Numbers
------------

The numbers that verification needs are listed below.

============================================  ==================================
Item                                          Value
============================================  ==================================
Receive release, last beat to first AXI beat  at most 24 cycles
Receive release, earliest                     at least 4 cycles
Transmit, last W beat to first TLP beat       at most 30 cycles
Fence set after the write's last beat         at most 4 cycles
No new request of the fenced function         from 8 cycles after that beat
Completion timeout after the MRd is queued    2^16 to 1.25 x 2^16 cycles
Orphan hold after a timeout                   at least one more 2^16 cycles
Key load, key store handshake to valid        at most 200 cycles
Zeroization of every key                      at most 4,096 cycles
GCM datapath, input beat to output beat       15 cycles
GCM tag after the last output beat, transmit  at most 4 cycles (small: 6)
GCM tag after the last output beat, receive   at most 2 cycles (small: 4)
Payload per TLP, sent and received            at most 256 bytes
Read request sent                             at most 512 bytes
Completion buffer, large                      64 KiB, 128 slots of 512 bytes
Completion buffer, small                      16 KiB, 32 slots of 512 bytes
MSI-X vectors                                 PF 32, VF 8
BAR0                                          PF 1 MiB, VF 64 KiB
DOE mailboxes                                 4 KiB write, 4 KiB read
APB access to the DOE window                  3 wait states
============================================  ==================================

The receive release ends at the first AW, AR, or R beat of completion data.
The latencies are measured with the path idle, no backpressure and credits
available, on the shortest stream TLP. The credits advertised and the buffer
sizes are given in section 2.4.

The receive stream engine stages for the last beat of a stream completion
are given below in cycles, counted from the cycle in which the engine takes
that beat from the router, with the path idle. The GCM stages take the
latencies given above.

==========================================  =======  =======
Receive stream engine stage                 Large    Small
==========================================  =======  =======
Beat taken from the router                  0        0
Stage 1, beat offered to the GCM            1        1
Plaintext beat out of the GCM               16       16
Rows written, end record at the queue head  17       17
GCM tag, compare and verdict, at most       18       20
``cv_*`` to the DMA unit, at most           19       21
==========================================  =======  =======

The DMA unit releases a completed read in the stages below, counted from the
cycle V in which the verdict of its last completion reaches it. Row 0 of the
oldest waiting read of each AXI ID is held in a stage RAM of one row per ID.
It is copied from the completion buffer write that brings it, or read from
the buffer in an idle read cycle when the read becomes the oldest of its ID
after that write.

.. table:: DMA release stages

   ===========  ==========  ===================================================
   Step         Cycle       Action
   ===========  ==========  ===================================================
   Verdict      V           The verdict completes the read, the stage RAM is
                            read and the beat enters the R FIFO
   First beat   V + 1       ``s_dma_rvalid`` with row 0 from the stage RAM
   Row 1        V + 1       Completion buffer read of the second row
   Second beat  V + 3       Then one beat per cycle
   ===========  ==========  ===================================================

This path is taken when row 0 was staged in V or earlier, the R FIFO is empty
and no other read is being released. A read that has failed, whose function
is fenced, or that waits for earlier posted writes (section 10.1) does not
take it. Such a read, and any read on a busy path, waits for the release
pick. It shows ready in V + 1, reads row 0 from the buffer in V + 2, and its
first beat leaves in V + 4 at the earliest.

12.2 Performance targets
------------------------

The four targets of the requirements are listed below. They are measured by
the top-level tests in the large build.

- With every stream encrypting, 256-byte posted writes offered at full rate in
  both directions show at most 5% idle beats over 20,000 TLPs.
- Receive release takes at most 24 cycles and transmit at most 30 cycles, as
  defined in section 12.1.
- A key-set switch, or locking and unlocking one function, under full traffic
  drops no TLP and stalls the streams at most 2 cycles.
- After a write to a locked field, the function issues no new request from
  8 cycles after the write is accepted, and receives no further completion
  data on ``s_dma``.

An idle beat is a cycle between the first and the last beat of the run in
which the stream carries no beat although traffic is waiting.

12.3 Known limits
-----------------

The receive half of the idle-beat target cannot be met with the 64-bit MMIO
master. A 256-byte posted write arrives in 5 beats, which is 51 bytes per
cycle, and the MMIO master drains 8 bytes per cycle, so at least 84% of
receive beats are idle in steady state. No buffer hides this, because 20,000
such writes carry 5.1 MB. The test measures the target and the miss is
listed as a known issue. Full-rate receive traffic that the design supports
is completion data, which is measured as well.

The router looks up one completion per cycle, so a beat in which two
completions start costs one more cycle, in which ``s_rx_ready`` is low. That
cycle falls within the four cycles after the beat is taken. Two completions
start in one beat only when the first one starts and ends in segment 0, so it
has at most eight DWs with its header. The block's reads are whole rows at
aligned addresses and their completions are split at the read completion
boundary, so such a completion either carries no data, with a status that
ends its read, or is an unexpected completion. Neither occurs in normal
traffic, and the router keeps one lookup port.

The GCM input stage refuses a beat while more than LANES + 2 GHASH blocks
wait after the blocks that the GHASH takes in that cycle (4 in the small
build, 6 in the large one). A beat then brings at most six blocks at two
lanes, so the tag bound of section 12.1 holds for every beat of the small
build. In the large build a beat whose two short TLPs bring seven or eight
blocks can deliver a tag one cycle late. A stream TLP carries its counter and
tag between the GCM's bytes and has at least 40 bytes, so a beat of stream
TLPs brings at most five blocks and never meets the case. A lower limit in
the large build would slow packed 256-byte TLPs below one every 5 cycles.

12.4 Receive rows and completion buffer
---------------------------------------

The receive stream engine takes one router beat per cycle. A beat carries at
most two TLPs: the one that is open or starts in segment 0, and one that
starts in segment 1. Both go through the GCM in one beat with one side
record, and the row assembly packs the payload into rows of DATA_W bits. A
completion's rows start at the lane given by its lower address, in the read
slot of its tag. Posted rows start at lane 0 and go to the posted buffer,
whose two banks are chosen by row parity.

Each entry of the verdict queue holds the end records of one GCM beat. The
second end record belongs to a clear TLP without a prefix that starts and
ends in segment 1 beside the end of the first TLP. It needs no tag, no
header for the error log and no lookup, so both records of an entry take
their verdict in the same cycle. The posted and non-posted buffers take two
entries per cycle, the first record's entry ahead of the second's.

The completion buffer holds the read slots of section 12.1 in four
single-port banks, chosen by the two low bits of the row number. It takes two
row writes per cycle, which must fall in different banks, and one read per
cycle for the DMA release logic. The writes always win their banks. A read
whose bank is being written waits, unless its row was written in the
previous cycle, in which case a bypass register serves it.

The row pairs that the engine writes in one cycle are listed below. Both rows
of a pair belong to one completion and are consecutive, so they never share a
bank.

=========================================  =========================================
First write                                Second write
=========================================  =========================================
Row filled or ended by the beat            Next row, when the last beat of the
                                           completion ends past a row boundary
Head row held from the previous beat       Row filled or ended by the beat
=========================================  =========================================

A completion that starts in segment 1 beside the tail of another TLP fills
its first row in that beat when its lower address points into the last two
DWs of a row. That row is held for one beat and written with the next beat
of the same completion, because the tail may already take both write ports.
A frame cut short that ends with a held row and two more rows does not write
its last row. This is harmless, because such a completion fails.

Posted rows are written in the order of their row numbers, two per cycle, so
the two rows of a cycle are consecutive and fall in different banks. A beat
emits three posted rows when the tail of a posted write ends past a row
boundary in segment 0 and a short posted write starts and ends in segment 1.
The third row is written one cycle later from a carry register. A beat that
follows a carry starts with a new TLP, because the short write ended in the
beat before, and a new TLP emits at most one row in its first beat. That
beat therefore emits two rows at most, and the carry never holds more than
one row. A carried row is the last row of its TLP, and the posted buffer
reads it no earlier than two cycles after its verdict, so it is written
before it is read.

Completion verdicts leave on ``cv_*`` at one per cycle, because the DMA unit
takes one. When an entry carries two completions, the second verdict waits
in a queue of TAG_N/2 + 4 entries, and later verdicts queue behind it in
order. A verdict goes straight to ``cv_*`` when nothing waits, so the queue
adds no cycle on an idle path. The head of the queue and its empty flag are
registers, loaded one cycle ahead with the entries written in that cycle
forwarded, so ``cv_*`` are selected between registers and the read of the
queue's array stays off the path into the DMA unit. The second completion of
an entry carries no data. A read is answered without data only with a status
other than Successful Completion, which ends the read (section 8.2), and its
tag is not used again before the verdict has left. Each entry with two
completions adds one waiting verdict at most, so a run of such entries
longer than the queue would need more reads ended than there are read tags.
Four more entries cover the first entry of such a run, whose first
completion may carry data.

The second write port was added because, with one write per cycle, a
completion whose last beat ended past a row boundary needed a second write
cycle and the input stage refused the following beat. Back-to-back 256-byte
completions at random offsets lost beats in this way in both builds, and a
completion head that filled its first row beside a tail took its beat in two
cycles.

Every row of a completion is written in the cycle after its last beat leaves
the GCM, which is the cycle in which its end record reaches the head of the
verdict queue. The verdict is made in the cycle in which the GCM tag arrives
and the record is at the head of the queue, and ``cv_*`` report it in the
next cycle when no completion verdict waits. The DMA unit may therefore read every row of a completion from
its verdict on.

A beat still takes two cycles in the cases below. The TLPs that the block
receives in normal operation, on streams and in the clear, produce none of
them but the last, which a clear request among stream completions can, so
otherwise it takes one beat per cycle with two starts per beat. A completion
for one of the block's reads carries whole rows, because a read is whole
beats at an aligned address and completions are split at the read
completion boundary, so its rows start at lane 0 and it has more than five
payload DWs.

- Both of its TLPs end in it and the TLP in segment 1 has a stream prefix
  or completion data. A frame of at most eight DWs is never a valid stream
  TLP, and completion rows of the second TLP would need more than the two
  write ports.
- The TLP in segment 1 is a clear completion whose head fills a row, which
  can leave more than one row to hold.
- The first TLP's frame is cut short inside its message. The GCM then takes
  pad beats up to the length in the header.
- A clear CfgRd0 in segment 0 of a beat whose segment 1 starts a stream
  completion moves the later completion starts to segment 1, and
  ``s_rx_ready`` is then low for one cycle with a beat offered, 3 cycles
  after the read's header.

The DMA unit counts the completions that have claimed rows and wait for their
verdicts, and a completion that fits its tag must never find that count full.
A claimed completion carries at least one row, so at most one of them ends in
any beat. When a completion is looked up, its own last beat and that of
every earlier claimed completion still without its verdict are in the places
below. A register holds at most one such beat, and the GCM takes at most one
per cycle. The count is sized to their sum.

==========================================  =======  =======
Place of the last beat                      Large    Small
==========================================  =======  =======
Not yet past the lookup                     1        1
Router stage register and output register   2        2
Engine skid register and stage 1            2        2
Taken by the GCM, verdict not yet reported  18       20
Claims counted at most                      23       25
==========================================  =======  =======

The GCM row holds the GCM latency, the tag delay and the verdict register of
section 12.1. The verdict queue adds nothing to it, because it takes at most
one end record per cycle and each record leaves within the tag delay of its
last beat. Backpressure anywhere on the path stops the lookup at the router
while these places are full, so it never raises the count. Two completion
starts in one beat are looked up in two cycles (section 12.3).

A completion with a status other than Successful Completion ends its read
at the lookup when it is clear. On a stream it fails its read at the lookup
but ends it only at its verdict, and only when its tag verified, because a
TLP that fails its tag may carry any header (section 8.2). The verdict
register reports every stream completion with such a status on ``ce_*``,
with its tag, function, stream and whether it verified, one per cycle and in
lookup order. The tag table marks a read when such a completion names it at
the lookup, and the tag of a marked read does not retire. A report with the
read's tag, function and stream clears the mark, and ends the read when the
completion verified. A ``link_reset`` clears every mark, because it discards
the completions in flight.

The read was first ended at the lookup on a stream as well. A CRS, UR or CA
completion on the read's stream whose tag then failed had ended the read
before its verdict, so the completions that the host still owed for it were
logged as unexpected completions, and the first of them took the first error
pointer and header log. Without the mark, a read whose remaining bytes arrive
before that verdict could retire, and the verdict could then end a later
read that takes the same tag.

The mark is one bit per tag. Every completion that sets it is on the read's
stream, so when a second one follows the first in flight, the first either
verified and ended the read, or failed its tag and failed the stream, which
drops the second. A first completion that verifies with the discard bit set
clears the mark without ending the read, and a second one behind it then
fails the read without ending it, so the tag waits for the completion
timeout.

Configuration requests leave the beat stream at the router and wait for the
configuration space in a queue of four entries, which takes one request per
cycle. The parser's skid, input and output registers and the router's
stage 1 register hold one beat each, and a beat of the small build carries
one request, so the receive path of the small build holds eight
configuration requests before ``s_rx_ready`` falls. The controller can then
spend all 8 of the small build's non-posted data credits on configuration
writes that arrive faster than the configuration space takes them, one in
four cycles, or while it waits on its completions. Each credit returns two
cycles after the configuration space takes its request, and none is
withheld beyond that.

13 MSI-X, error reporting and DOE
=================================

The MSI-X and error unit serves the MSI-X table and PBA of every function,
turns interrupt requests into MWr TLPs, keeps the AER registers and sends the
error messages. It takes table and PBA requests from the MMIO master and AER
accesses from the configuration space, and its TLPs leave through the
transmit posted and completion queues (section 9). The DOE unit serves the
PF's DOE capability, reached through the configuration space, and the DOE
firmware registers, reached through the APB slave.

13.1 MSI-X table and PBA
------------------------

Each function has its MSI-X table and pending bit array (PBA) in BAR0 at the
offsets of section 4.5. The PF has 32 vectors and a VF has 8. The ranges that
the MSI-X unit serves are listed below. Other offsets of the MSI-X region
go to the MMIO master.

=========  ===========================  ===========================
Structure  PF                           VF
=========  ===========================  ===========================
Table      0xF0000 to 0xF01FF           0xE000 to 0xE07F
PBA        0xF8000 to 0xF8007           0xF000 to 0xF007
=========  ===========================  ===========================

Entry v of the table is 16 bytes at table offset 16v and holds the fields
below.

=======  ====================  ========  ==============================================
Offset   Field                 Access    Content
=======  ====================  ========  ==============================================
0x0      Message Address       RW        Bits [31:2] of the address, bits [1:0] read 0
0x4      Message Upper Addr    RW        Bits [63:32] of the address
0x8      Message Data          RW        Data of the MWr
0xC      Vector Control        RW        [0] Mask, reset value 1. Other bits read 0
=======  ====================  ========  ==============================================

The PBA is one QW. Bit v of its low DW is the pending bit of vector v, and
its high DW reads zero. The PBA is read-only and writes to it have no effect.
Message Address, Upper Address and Data hold no reset value. They read as
undefined until the host writes them, and a message is sent only from an
unmasked vector, which the host unmasks after writing its entry.

A request to the table or PBA is served when its Length is 1 DW, or 2 DW
starting at an 8-byte aligned address. A read gets a CplD of its Length with
Successful Completion, and the byte count and lower address follow the PCIe
rules for its byte enables. A write changes a DW only when all four of its
byte enables are set, and a DW with some enables clear is left unchanged. A
request of any other size is not performed: a read gets a CA completion, a
write has no effect, and both are logged as a completer abort (section 13.4).
Completions go through the transmit completion queue as TLPs of the function,
so those of a bound function leave on its stream.

Whether a request reaches the table is decided by the function's state as in
section 8.1. A write that reaches the table is applied in every state, and
the write filter of section 7 has no table field. Requests are served in the
order they were received. A write is seen by every later read, and by every
interrupt request taken from 4 cycles after the write was taken by the MSI-X
unit. An interrupt request taken earlier may use the old or the new entry.

13.2 Interrupt requests
-----------------------

A request on ``s_msix`` for function f and vector v is decided as it is
taken, by the rules below in order. The first rule that matches applies.

#. f is FUNC_N or more, the VF does not exist (VF Enable clear or f above
   NumVFs), or v is not below the vector count of f. The request is dropped.
#. f is fenced (section 6.3) or its MSI-X Enable is clear. The request is
   dropped.
#. The pending bit of v is set, or its Mask is set, or the Function Mask of f
   is set, or Bus Master Enable of f is clear. The pending bit of v is set.
#. Otherwise one MWr is sent.

A pending bit is sent as one MWr, and cleared, once its vector and its
function are unmasked and f has MSI-X Enable and Bus Master Enable set and is
not fenced. A request to a vector whose bit is pending therefore adds no
second message.

Pending bits are sent by a two-level round-robin pick, at one message per
cycle that the posted queue allows. The first level picks a function among
those that have a pending bit that can be sent, starting after the function
it picked last, and registers it. The second level picks a pending vector of
the registered function, starting after the vector of that function sent
last, and the message is taken in the same cycle. The registered function is
kept until one of its vectors is taken, or dropped when it has none left that
can be sent. A pending bit that can be sent is therefore taken at the
earliest one cycle after its vector became pending and sendable.
The pending bit that rule 3 sets for a request on ``s_msix`` is written in
the cycle after the take, so the pick sees it one cycle later than PBA reads
and later requests, which see it from the cycle after the take.

The pick bounds the wait of every function. From the cycle after a vector of
function f is pending and can be sent, at most FUNC_N - 1 MSI-X messages of
other functions are taken before one of f. With the PF and VF 63 of the large
build both pending without pause, their messages therefore alternate after a
start-up of at most two messages. The DOE vector is served ahead of the pick
and is not counted.

The MWr carries the Message Data of the entry as its one DW of payload to the
Message Address. It has a 3 DW header when Message Upper Address is zero and
a 4 DW header otherwise, Length 1, First DW BE 0xF, Last DW BE 0, tag 0, TC
and Attr zero, and requester ID {bus, f}. It is queued in the transmit posted
queue as a TLP of f, so it takes f's binding (section 6.1) and is discarded as
a queued request of a fenced function (section 6.3).

MWrs for requests taken in different cycles leave in the order taken, except
that a pending message may leave before or after a request taken near its
unmask. ``s_msix_ready`` is also low in a cycle in which the table serves a
host access, a DOE interrupt or a pending vector, and while an error message
waits for the posted queue. The DOE capability raises PF vector 0 through the
same rules (section 13.5).

13.3 AER capability
-------------------

The AER registers of every function are listed below, at offsets from 0x100.
Offsets 0x2C to 0x3F read zero and ignore writes. The status, mask and
severity registers and the header log are sticky: they keep their values
through ``link_reset`` and function-level reset, and only ``rst`` clears
them.

=======  ============================  ========  ===========================================
Offset   Register                      Access    Content
=======  ============================  ========  ===========================================
0x00     Extended capability header    RO        PF 0x14020001, VF 0x00020001
0x04     PCI_ERR_UNCOR_STATUS          RW1C      Implemented bits, see below
0x08     PCI_ERR_UNCOR_MASK            RW        Implemented bits, reset 0
0x0C     PCI_ERR_UNCOR_SEVER           RW        Implemented bits, reset 0x00040000
0x10     PCI_ERR_COR_STATUS            RO        0
0x14     PCI_ERR_COR_MASK              RO        0
0x18     PCI_ERR_CAP                   RO        [4:0] First Error Pointer, other bits 0
0x1C     PCI_ERR_HEADER_LOG            RO        Header DW 0 to 3 at 0x1C to 0x28
=======  ============================  ========  ===========================================

The implemented uncorrectable bits are POISON_TLP (12), COMP_TIME (14),
COMP_ABORT (15), UNX_COMP (16), MALF_TLP (18), UNSUP (20) and IDE_CHECK (28),
which is mask 0x1015D000. The other bits read zero and ignore writes. A
severity bit of 1 makes the error fatal. No correctable error is reported,
so no ERR_COR is sent.

The header log holds the header of the TLP of the first error. Byte 0 of the
header is in bits [31:24] of DW 0, as the PCIe header log is laid out. An
error without a TLP (a completion timeout) logs a header of zero. A table
access of the wrong size logs the header of its TLP as received, as every
other error with a TLP does. The First Error Pointer and the header
log are valid while the status bit that the pointer names is set. The host
releases them by clearing that bit. When no first error is held they keep
their last values, and after ``rst`` they read zero.

13.4 Error logging and messages
-------------------------------

An error of function f with AER bit e (section 8.5) has the effects below in
the cycle it is logged.

- Bit e of f's uncorrectable status is set.
- If e is not masked and f holds no valid first error, the First Error
  Pointer is set to e and the header log takes the TLP's header. When
  several unmasked errors of f are logged in one cycle, which of them is
  recorded is free.
- PCI_EXP_DEVSTA of f sets FED when e is fatal and NFED otherwise, masked or
  not, and URD as well for UNSUP.
- PCI_STATUS of f sets SIG_TARGET_ABORT for a CA completion sent and
  DETECTED_PARITY for a poisoned TLP received.
- If e is not masked and f is not fenced, a message of e's class (ERR_FATAL
  or ERR_NONFATAL) is made pending for f when the class is enabled. A class is
  enabled when the matching reporting enable of f's PCI_EXP_DEVCTL (FERE or
  NFERE) is set or SERR Enable of the PF's PCI_COMMAND is set. An UNSUP error
  also needs URRE of f.

A completion received with UR status sets REC_MASTER_ABORT of the reading
function's PCI_STATUS, and one with CA status sets REC_TARGET_ABORT. Neither
is an AER error. When an error makes a message pending while the PF's SERR
Enable is set, SIG_SYSTEM_ERROR of f's PCI_STATUS is set. PCI_STATUS and PCI_EXP_DEVSTA
error bits are RW1C and are cleared by ``rst``, ``link_reset`` and a
function-level reset of their function. CED stays zero.

Each function has one pending bit per class. A pending message is sent once
and its bit cleared, and errors of the same class and function logged while
it is pending add no message. A message is never dropped because the posted
queue is full. The pending bits of a function are cleared when it is fenced,
by its function-level reset and by ``link_reset``, so a fenced function sends
no message. A message already handed to the posted queue still leaves.

The message is a Msg TLP with a 4 DW header and no payload, routed to the
root complex (Type 0x30), with Message Code 0x31 for ERR_NONFATAL and 0x33
for ERR_FATAL, requester ID {bus, 0}, tag 0, TC and Attr zero and header DWs 2
and 3 zero. Every message carries the PF's requester ID, whichever function
logged the error, and is queued as a TLP of the PF, so it leaves clear unless
the PF itself is bound. The host finds the function in the AER status
registers.

13.5 DOE capability
-------------------

The PF's DOE capability at 0x180 carries data objects between the host and
firmware through a write mailbox and a read mailbox of 1,024 DW each. Its
registers are listed below, at offsets from 0x180. A VF has none.

=======  =====================  ======================================================
Offset   Register               Content
=======  =====================  ======================================================
0x00     Header                 0x0001002E (DOE, version 1, next 0)
0x04     PCI_DOE_CAP            0x00000001: Interrupt Support, message number 0
0x08     PCI_DOE_CTRL           [0] Abort, writes 1, reads 0. [1] Interrupt Enable,
                                RW. [31] Go, writes 1, reads 0
0x0C     PCI_DOE_STATUS         [0] Busy. [1] Interrupt Status, RW1C. [2] Error.
                                [31] Data Object Ready
0x10     PCI_DOE_WRITE          Write appends one DW to the write mailbox, read 0
0x14     PCI_DOE_READ           Read returns the current response DW, write advances
=======  =====================  ======================================================

A control or status bit is written only when the byte enable of its byte is
set. A mailbox write acts on the whole DW when any byte enable is set. The
host exchange runs as follows.

#. The host writes the request object DW by DW to PCI_DOE_WRITE. The object
   length is taken from bits [17:0] of its second DW, where 0 means 2^18 DW.
#. The host writes Go. Busy is set, and firmware sees the request (section
   13.6).
#. Firmware reads the request, writes the response and sends it. Busy
   clears, the write mailbox is emptied, Data Object Ready is set and
   Interrupt Status is set.
#. The host reads PCI_DOE_READ and writes it to advance, once per DW. The
   write that advances past the last DW clears Data Object Ready.

Error is set, and the access has no other effect, in the cases below. While
Error is set, PCI_DOE_WRITE writes and Go are ignored, and only Abort clears
it.

- A PCI_DOE_WRITE write while Busy or Data Object Ready is set.
- A PCI_DOE_WRITE write when the write mailbox already holds 1,024 DW. The
  object is discarded.
- Go while Busy or Data Object Ready is set.
- Go when the mailbox holds fewer than 2 DW or a count other than the
  object length. The object is discarded.
- A PCI_DOE_READ write while Data Object Ready is clear.

A PCI_DOE_READ read while Data Object Ready is clear returns zero. Abort
acts in the cycle it is written, from any state and whatever firmware is
doing: both mailboxes are emptied, Busy, Error and Data Object Ready clear,
any request held by firmware is withdrawn and Interrupt Status is set. Abort
and Go in one write act as Abort alone.

When Interrupt Status goes from 0 to 1 with Interrupt Enable set, the PF's
vector 0 is requested as by ``s_msix`` (section 13.2). ``link_reset`` and a
function-level reset of the PF act as Abort, except that Interrupt Status and
Interrupt Enable are cleared. ``rst`` clears every DOE register, including
the firmware registers of section 13.6.

13.6 DOE firmware registers
---------------------------

Firmware serves the DOE through the APB registers below. Other offsets from
0x1018 to 0x1FFF read zero and ignore writes. Every access takes wait states.

=======  ==============  ======  =========================================================
Offset   Name            Access  Content
=======  ==============  ======  =========================================================
0x1000   DOE_STATUS      RO      [0] Request ready. [1] Busy. [2] Data Object Ready.
                                 [3] Error. [4] Aborted. [26:16] Request length in DW,
                                 zero while Request ready is clear
0x1004   DOE_CTL         WO      [0] Send the response. [2] Clear Aborted
0x1008   DOE_RSP_LEN     RW      [10:0] Response length in DW, reset 0
0x100C   DOE_PTR         RO      [10:0] Request read pointer. [26:16] Response write
                                 pointer
0x1010   DOE_REQ_DATA    RO      Next request DW
0x1014   DOE_RSP_DATA    WO      Next response DW
=======  ==============  ======  =========================================================

Request ready is set by an accepted Go and cleared by Send and by Abort. Both
pointers are set to zero when Request ready is set and by every event that
sets Aborted. A DOE_REQ_DATA read returns the request DW at the read pointer
and advances it, and returns zero without advancing once the pointer has
reached the request length or when Request ready is clear. A DOE_RSP_DATA
write stores the DW at the write pointer and advances it, and is ignored when
Request ready is clear or the pointer is at 1,024. Send, while Request ready
is set, makes the first DOE_RSP_LEN DW of the read mailbox the response,
where values above 1,024 act as 1,024. Send with DOE_RSP_LEN 0 ends the
request with no response. Busy clears, Data Object Ready stays clear and
Interrupt Status is set, so a host waiting for the DOE interrupt learns that
no response will come, and PF vector 0 is requested as section 13.5 gives.
Send is ignored while Request ready is clear.

Aborted is set by a host Abort, by ``link_reset`` and by a function-level
reset of the PF, and cleared by DOE_CTL bit 2. IRQ_STATUS bit 8 is set when
Request ready is set and when Aborted is set. A request that firmware was
reading or answering when the host aborted is gone, and its later
DOE_RSP_DATA writes and its Send are ignored.

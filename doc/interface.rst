Interface Specification
=======================

Hahndorf-VDEC decodes pictures of up to 16 streams on one pipeline.
Software opens a stream through registers, places picture descriptors in
the stream's ring in memory and writes the ring's tail. The block reads
each descriptor and the slice data it names, writes the decoded picture
into the stream's buffers and posts a completion record that software
reads over APB. This document specifies everything that is visible at the
block's ports: signals, registers, memory formats, completion and error
behaviour. Register offsets and fields are also given as C macros in
``include/hv_regs.h``.

Ports
-----

One clock drives the core, AXI and APB. Every input is sampled and every
output launched on the rising edge of ``clk``.

=============== ====== =========== ==================================================
Port            Dir.   Width       Description
=============== ====== =========== ==================================================
clk             in     1           clock, 425 MHz
rst_n           in     1           asynchronous active-low reset
paddr           in     16          APB4 byte address
psel            in     1           APB4 select
penable         in     1           APB4 enable
pwrite          in     1           APB4 write
pwdata          in     32          APB4 write data
pstrb           in     4           APB4 write strobes
pprot           in     3           APB4 protection (ignored)
prdata          out    32          APB4 read data
pready          out    1           APB4 ready
pslverr         out    1           APB4 error
aw*, w*, b*     AXI4   see below   write address, data and response channels
ar*, r*         AXI4   see below   read address and data channels
irq             out    1           level interrupt, active high
=============== ====== =========== ==================================================

The AXI4 master uses 40-bit addresses (``awaddr``, ``araddr``), 4-bit IDs
(``awid``, ``bid``, ``arid``, ``rid``) and a data width of 128 bits in the
full build and 64 bits in the avc build (``wdata``, ``wstrb``, ``rdata``).
The remaining AXI4 signals are ``awlen``, ``awsize``, ``awburst``,
``awlock``, ``awcache``, ``awprot``, ``awqos``, ``awvalid``, ``awready``,
``wlast``, ``wvalid``, ``wready``, ``bresp``, ``bvalid``, ``bready``,
``arlen``, ``arsize``, ``arburst``, ``arlock``, ``arcache``, ``arprot``,
``arqos``, ``arvalid``, ``arready``, ``rresp``, ``rlast``, ``rvalid`` and
``rready``, with their AXI4 widths.

Every burst is INCR with full-width beats (``AxSIZE`` of 4 or 3), starts on
a 16-byte boundary, is at most 256 bytes long and never crosses a 4 KB
boundary. ``AxCACHE`` is 0011, ``AxPROT``, ``AxLOCK`` and ``AxQOS`` are 0.
``rready`` and ``bready`` are high whenever the block is out of reset, so
the block never back-pressures a response. Responses with different IDs
may return in any order. Each read client has its own ``ARID`` and each
write client its own ``AWID``:

====== ================================== ====== ====================================
ARID   Read traffic                       AWID   Write traffic
====== ================================== ====== ====================================
0      rings, descriptors, slice lists,   0      row scratch
       tables
1      slice data                         1      motion store
2      row scratch                        2      picture output (tiled and raster)
3      co-located motion
4      reference pixels
====== ================================== ====== ====================================

APB transfers follow APB4. The block inserts at most 8 wait states. A
register write acts in the second cycle of its access phase.
A write with ``pstrb`` other than 1111 gets ``pslverr`` and changes
nothing. An access to an address that is not in the register map gets
``pslverr`` and reads return zero.

Reset
-----

``rst_n`` is asserted asynchronously and released through the block's own
two-stage synchroniser, so the logic leaves reset on the second rising
edge of ``clk`` after ``rst_n`` rises. While ``rst_n`` is low and until the
synchroniser releases it, ``pready`` is low, ``irq`` is low and no AXI
``VALID`` is high. The hardware reset clears every register, closes every
stream, empties every completion FIFO and clears every ring head, so no
stream can start before software opens it. The DPB address tables keep
their contents through ``rst_n`` and are undefined after power-up. The AXI
interconnect and memory must be reset together with ``rst_n``, because
transactions in flight are abandoned. In the first cycle after reset an
APB access is accepted normally.

The engine reset (``CTRL.ENGINE_RESET``) resets the decode engine and
keeps the registers. It is described under Engine reset below.

Registers
---------

All registers are 32 bits wide. Fields not listed read as zero and
ignore writes. The global registers are:

======== ================ ====== ==============================================================
Offset   Name             Access Fields
======== ================ ====== ==============================================================
0x0000   ID               RO     0x48564443
0x0004   BUILD            RO     [0] AVC_BUILD, [1] H264, [2] MPEG2, [3] MPEG4, [4] JPEG
                                 (standards the build decodes today), [15:8] streams (16),
                                 [23:16] AXI data bytes (16 or 8)
0x0008   CTRL             RW     [0] ENGINE_RESET: write 1 to start an engine reset, reads 1
                                 until it has finished, writing 0 has no effect
0x000C   STATUS           RO     [0] ENGINE_RESET_BUSY, [1] BUSY (a picture is in flight),
                                 [7:4] stream of the picture in flight
0x0010   IRQ_STATUS       W1C    [15:0] CPL per stream, [16] ERROR
0x0014   IRQ_ENABLE       RW     [15:0] CPL enables, [16] ERROR enable
======== ================ ====== ==============================================================

``IRQ_STATUS.CPL[s]`` is set when a record is pushed into stream s's
completion FIFO. ``IRQ_STATUS.ERROR`` is set when a picture completes with
status FENCE_ERROR. Both are cleared by writing one. ``irq`` is high while
any bit of ``IRQ_STATUS & IRQ_ENABLE`` is set. When a set and a clear of
the same bit meet in one cycle, the bit stays set.

Each stream s has a block of registers at ``0x0100 + 0x40*s``:

======== ================ ====== ==============================================================
Offset   Name             Access Fields
======== ================ ====== ==============================================================
0x00     S_CFG            RW\*   [1:0] STD (0 H.264, 1 MPEG-2, 2 MPEG-4, 3 JPEG),
                                 [2] OUT_FMT (0 tiled, 1 NV12), [3] INTERLACED,
                                 [8:4] N_DPB (0 to 17)
0x04     S_SIZE           RW\*   [8:0] WIDTH_MBS (3 to 256), [24:16] HEIGHT_MBS (3 to 256):
                                 the largest picture of the stream in macroblocks
0x08     S_RING_LO        RW\*   ring base address bits [31:8], bits [7:0] read as zero
0x0C     S_RING_HI        RW\*   [7:0] ring base address bits [39:32]
0x10     S_RING_SIZE      RW\*   [12:0] number of ring entries (1 to 4096)
0x14     S_TAIL           RW     [11:0] index of the next entry software will fill
0x18     S_HEAD           RO     [11:0] index of the oldest entry not yet completed
0x1C     S_CTRL           WO     [0] OPEN, [1] CLOSE
0x20     S_STATUS         RO     [0] OPEN, [1] CLOSING, [2] IDLE, [3] ACTIVE,
                                 [11:8] CPL_COUNT (0 to 8)
0x24     S_CPL_SEQ        RO     sequence number of the oldest completion record
0x28     S_CPL_MBS        RO     [17:0] macroblocks of the picture (MCUs for JPEG)
0x2C     S_CPL_STATUS     RO     [17:0] concealed macroblocks, [27:24] status code,
                                 [31] VALID (the FIFO holds a record)
0x30     S_CPL_POP        WO     any write removes the oldest record
0x34     S_DPB_BYTES      RO     bytes of one DPB buffer for S_SIZE
======== ================ ====== ==============================================================

Registers marked RW\* can be written only while the stream is idle. A
write to them while the stream is open or closing gets ``pslverr`` and
changes nothing. A write of S_TAIL with a value not below S_RING_SIZE gets
``pslverr``.

The DPB address table of stream s holds 17 entries at
``0x1000 + 0x100*s + 8*i``: ``DPB_LO`` (address bits [31:8], bits [7:0]
read as zero) and ``DPB_HI`` at +4 (bits [39:32] in [7:0]). The entries
are RW\* like S_CFG. DPB buffers are 256-byte aligned.

Streams
-------

Software configures an idle stream (S_CFG, S_SIZE, ring, DPB table), sets
S_TAIL to the first entry it will fill (normally 0) and writes
``S_CTRL.OPEN``. Opening sets S_HEAD to 0, clears the sequence counter
and empties the completion FIFO. ``OPEN`` gets ``pslverr`` and is ignored
when the stream is not idle, or when S_SIZE, S_RING_SIZE or N_DPB is out
of range (N_DPB may be 0 only for JPEG).

The ring holds S_RING_SIZE descriptors of 256 bytes at consecutive
addresses. The entries from S_HEAD up to but not including S_TAIL, with
wrap, are submitted. Software submits a picture by writing its
descriptor into entry S_TAIL and then writing S_TAIL plus one (0 after
the last entry). A ring with S_TAIL equal to S_HEAD is empty, so at most
S_RING_SIZE minus one entries are submitted at a time.

The block serves open streams round-robin among those with a submitted
entry and a completion FIFO that is not full. Each picture completes
exactly once. Completion pushes one record into the stream's FIFO and
advances S_HEAD by one in the same cycle, and nothing else moves S_HEAD.
A record holds the sequence number (0 for the first picture after open,
counting up by one), the macroblock count of the picture, the number of
concealed macroblocks and the status code. A picture that never started
(DESC_ERROR, UNSUPPORTED, an AXI error before its start, or ABORTED by a
close) reports zero macroblocks. The FIFO holds 8 records.
Software reads the oldest record in S_CPL_SEQ, S_CPL_MBS and S_CPL_STATUS
and removes it with a write to S_CPL_POP. A pop of an empty FIFO has no
effect.

``S_CTRL.CLOSE`` sets the stream's CLOSING flag (it has no effect on a
stream that is not open). A picture of the stream that is in flight
finishes normally. A picture that was only prefetched is discarded. Each
entry still submitted then completes, in ring order and without being
read for decoding, with status ABORTED, one whenever the completion FIFO
has room, so a closing stream never holds up another stream. When no
submitted entry is left and no picture is in flight, OPEN and CLOSING
clear and IDLE is set. IDLE is ``!OPEN && !CLOSING``. ACTIVE is set while
a picture of the stream is in flight.

Status codes
~~~~~~~~~~~~

====== ============= ==========================================================
Code   Name          Meaning
====== ============= ==========================================================
0      OK            decoded without error
1      CONCEALED     a syntax or bitstream error was found, the concealed count
                     gives the macroblocks concealed
2      ABORTED       not decoded (stream closed) or stopped by an engine reset
3      DESC_ERROR    the descriptor failed validation, nothing was written
4      AXI_ERROR     an AXI error response was received (see Errors)
5      UNSUPPORTED   the standard or feature is not decoded by this build
6      FENCE_ERROR   a write outside the stream's buffers, or a reference read
                     of a DPB index not below N_DPB, was suppressed
====== ============= ==========================================================

When several apply, the highest row in this order wins: DESC_ERROR,
UNSUPPORTED, ABORTED, AXI_ERROR, FENCE_ERROR, CONCEALED, OK.

Descriptor
----------

A descriptor is 256 bytes of little-endian 32-bit words. Addresses are
split into a low word (bits [31:0]) and a high word (bits [39:32] in
[7:0]). Reserved words and fields must be zero.

====== =============== =========================================================================
Word   Name            Fields
====== =============== =========================================================================
0      D_CTRL          [1:0] STD, [3:2] STRUCTURE (0 frame, 1 top field, 2 bottom field,
                       3 MBAFF frame), [4] REFERENCE, [5] CABAC, [6] TRANSFORM_8X8,
                       [7] CONSTRAINED_INTRA, [9:8] CHROMA (0 monochrome, 1 4:2:0,
                       2 4:2:2, 3 4:4:4), [10] WEIGHTED_PRED, [12:11] WEIGHTED_BIPRED_IDC,
                       [13] DIRECT_8X8_INFERENCE, [14] CONCEAL_REF_VALID,
                       [20:16] TARGET_DPB, [25:21] CONCEAL_REF_DPB,
                       [26] TRANSFORM_BYPASS (qpprime_y_zero_transform_bypass_flag)
1      D_SIZE          [8:0] WIDTH_MBS, [24:16] HEIGHT_MBS (of the frame)
2      D_CROP_XY       [12:0] CROP_X, [28:16] CROP_Y (pixels, even)
3      D_CROP_WH       [12:0] CROP_WIDTH, [28:16] CROP_HEIGHT (pixels, at least 1)
4      D_QP_OFFSET     [4:0] CB_QP_OFFSET, [12:8] CR_QP_OFFSET (two's complement)
5      D_POC           PicOrderCnt of the picture (two's complement)
6, 7   D_BS_ADDR       start of the picture's bitstream data
8      D_BS_LEN        bytes of bitstream data
9      D_BS_BIT        [2:0] bit offset of the first bit in the first byte (0 is the MSB)
10, 11 D_SLICE_LIST    address of the slice list, 16-byte aligned
12     D_SLICE_COUNT   [16:0] number of slice entries
13, 14 D_SCALING       H.264 scaling table, 16-byte aligned, 0 for flat matrices
15, 16 D_QUANT         MPEG-2 and MPEG-4 quantiser matrices or JPEG quantisation tables,
                       16-byte aligned
17, 18 D_HUFF          JPEG Huffman tables, 16-byte aligned
19, 20 D_OUT_LUMA      NV12 or JPEG luma output, 16-byte aligned
21, 22 D_OUT_CHROMA    NV12 or JPEG chroma output, 16-byte aligned
23     D_OUT_PITCH     [15:0] bytes per output row, a multiple of 16
24     D_STD0          standard-specific word 0
25     D_STD1          standard-specific word 1
26     D_STD2          standard-specific word 2
27     D_REFS          [4:0] forward reference DPB index, [12:8] backward reference DPB
                       index (MPEG-2 and MPEG-4)
28     D_COLOC         [4:0] DPB index of the co-located picture, [5] bottom field, [7] valid
                       (H.264)
29     D_FIELD_POC     BottomFieldOrderCnt minus TopFieldOrderCnt of an H.264 frame or MBAFF
                       frame in a stream opened with S_CFG.INTERLACED (two's complement),
                       zero otherwise
====== =============== =========================================================================

D_COLOC names RefPicList1[0] of the picture's B slices and is zero for I
and P pictures. Every B slice of a picture must have the same
RefPicList1[0], because the motion store of that one picture is read for
every macroblock of the picture while D_COLOC is valid. P and I slices
may share such a picture with the B slices.

The standard-specific words are:

========== ======== =====================================================================
Standard   Word     Fields
========== ======== =====================================================================
MPEG-2     D_STD0   [1:0] picture_coding_type minus 1, [3:2] intra_dc_precision,
                    [4] q_scale_type, [5] alternate_scan, [6] intra_vlc_format,
                    [7] frame_pred_frame_dct, [8] concealment_motion_vectors,
                    [9] top_field_first, [10] second field of a frame whose first field
                    is a reference, [31:16] f_code[0][0], f_code[0][1],
                    f_code[1][0], f_code[1][1] (4 bits each, from bit 16 up)
MPEG-4     D_STD0   [1:0] vop_coding_type, [2] vop_rounding_type, [5:3] vop_fcode_forward,
                    [6] short_video_header, [7] data_partitioned, [8] reversible_vlc,
                    [9] resync_marker_disable, [14:10] vop_quant, [17:15] intra_dc_vlc_thr,
                    [18] quant_type, [23:19] bits of vop_time_increment
JPEG       D_STD0   [1:0] components minus 1, [3:2] sampling (0 gray, 1 4:2:0, 2 4:2:2,
                    3 4:4:4)
JPEG       D_STD1   [15:0] restart interval in MCUs (0 for none)
JPEG       D_STD2   byte c (c = 0 to 2) for component c: [1:0] quantisation table,
                    [2] DC Huffman table, [3] AC Huffman table
========== ======== =====================================================================

A JPEG descriptor gives the image size as the crop window, with CROP_X
and CROP_Y zero, and D_SIZE holds it in 16-pixel units rounded up, which
is checked against S_SIZE as for the other standards. The MCU grid is the
crop window rounded up to the MCU size of the sampling in D_STD0 (8x8
for gray and 4:4:4, 16x8 for 4:2:2, 16x16 for 4:2:0), and D_CTRL.CHROMA
is ignored. A gray picture has one component and the others three, in
the order Y, Cb, Cr of the scan. The scan is the picture's only scan, in
baseline sequential coding with one interleaved scan of all components.
The slice entry's data address is the first byte of entropy-coded data
after the SOS segment and its end address is one past the EOI marker,
or the end of the data where the file has none.

Slice list
~~~~~~~~~~

The slice list holds D_SLICE_COUNT entries of 32 bytes. For H.264 there is
one entry per slice in decoding order:

====== =============== =========================================================================
Word   Name            Fields
====== =============== =========================================================================
0      E_DATA_LO       address of the byte that holds the first bit of slice_data(), as the
                       NAL unit is stored (emulation prevention bytes included)
1      E_DATA_HI       [7:0] address bits [39:32], [10:8] bit offset of the first bit
                       (0 is the MSB)
2      E_END_LO        address one past the last byte of the NAL unit
3      E_END_HI        [7:0] address bits [39:32]
4      E_FIRST_MB      [16:0] first_mb_in_slice times 1 + MbaffFrameFlag
5      E_SLICE         [1:0] slice type (0 P, 1 B, 2 I), [7:2] SliceQPY, [9:8] cabac_init_idc,
                       [14:10] num_ref_idx_l0_active_minus1, [19:15] num_ref_idx_l1_active_minus1,
                       [20] direct_spatial_mv_pred_flag, [22:21] disable_deblocking_filter_idc,
                       [26:23] slice_alpha_c0_offset_div2, [30:27] slice_beta_offset_div2
6, 7   E_REF_TABLE     address of the slice's reference table (P and B slices), 16-byte aligned
====== =============== =========================================================================

For MPEG-2, MPEG-4 and JPEG the list holds exactly one entry whose data
and end addresses cover the picture data after the picture header, and
whose E_SLICE[7:2] holds the initial quantiser where the standard has
one. The hardware finds slices, video packets and restart intervals
itself. Slice data is read in aligned 16-byte units, none lying wholly
at or beyond the end address or wholly below the data address minus 2,
and a start code or marker cut by the end address is not found.

Tables
~~~~~~

The H.264 scaling table is 256 bytes. Bytes 0 to 95 hold the six 4x4
lists (Intra Y, Intra Cb, Intra Cr, Inter Y, Inter Cb, Inter Cr) and bytes
96 to 223 the two 8x8 lists (Intra Y, Inter Y), each already mapped to
raster order by the inverse zig-zag scan and with the fall-back rules of
the sequence and picture parameter sets applied. Bytes 224 to 255 are
reserved. Without a table every entry is 16.

The H.264 reference table of a P or B slice is 2048 bytes. Bytes 0 to 255
hold RefPicList0 and bytes 256 to 511 RefPicList1, 32 entries of 8 bytes
each: byte 0 [4:0] DPB index, [5] bottom field, [6] long-term, [7] valid,
then the PicOrderCnt of the reference as a 32-bit word at byte 4. In a
stream opened with S_CFG.INTERLACED, bytes 1 to 3 of a frame reference
hold its BottomFieldOrderCnt minus TopFieldOrderCnt (24-bit two's
complement), which the field macroblocks of MBAFF frames need for temporal
direct and implicit weights. Because PicOrderCnt is the smaller field
order count, it is TopFieldOrderCnt when the difference is zero or
positive and BottomFieldOrderCnt otherwise, and the same holds for D_POC
and D_FIELD_POC. Bytes
512 to 1023 and 1024 to 1535 hold the explicit weights of list 0 and list
1, 32 entries of 16 bytes: luma weight and offset, Cb weight and offset,
Cr weight and offset as 16-bit two's complement values in that order.
The word at byte 1536 holds [2:0] luma_log2_weight_denom and [10:8]
chroma_log2_weight_denom. Bytes 1600 to 1663 map the co-located
picture's references: byte 2k+b is the lowest RefPicList0 index that
refers to DPB buffer k (field b for field references), or 255 when none
does. The block reads bytes 0 to 511 and 1536 to 1663 of the table of
every P and B slice before it decodes the slice, and bytes 512 to 1535
only for a slice that uses explicit weighted prediction.

The MPEG-2 and MPEG-4 quantiser table is 128 bytes: the intra and then
the non-intra matrix, each in raster order. The JPEG quantisation table is
256 bytes: four 64-byte tables in raster order with 8-bit entries. The
JPEG Huffman table is 2048 bytes: DC table 0, DC table 1, AC table 0 and
AC table 1 at 512-byte steps, each holding the 16 BITS counts followed by
the HUFFVAL symbols as in the JPEG standard's DHT segment.

Buffers in memory
-----------------

Every picture of H.264, MPEG-2 and MPEG-4 streams is decoded into one DPB
buffer of its stream, named by D_CTRL.TARGET_DPB. With ``W`` and ``H`` the
stream's S_SIZE in macroblocks and ``N = W*H``, a DPB buffer holds:

=============== ================== ===========================================
Part            Byte offset        Size in bytes
=============== ================== ===========================================
luma plane      0                  256 N
chroma plane    256 N              128 N
motion store    384 N              256 N
row scratch     640 N              832 W
=============== ================== ===========================================

S_DPB_BYTES reads ``640 N + 832 W``. A picture smaller than S_SIZE uses
its own width in macroblocks for the macroblock index and stays inside
the buffer.

Both planes are macroblock-tiled with macroblocks in raster order.
Macroblock ``m = y*width + x`` has its luma at ``256 m`` (16 rows of 16
bytes) and its chroma at ``256 N + 128 m`` (8 rows of 16 bytes, each row
holding Cb0 Cr0 Cb1 Cr1 up to Cb7 Cr7). In a stream opened with
S_CFG.INTERLACED the rows of each macroblock are stored field-separated:
luma row slot k holds frame row 2k for k below 8 and row 2(k-8)+1 from 8,
chroma row slot k holds row 2k for k below 4 and row 2(k-4)+1 from 4. A
field picture's macroblock row covers the matching field rows of two
frame macroblock rows, and the picture writes the row slots of its own
parity only (luma slots 0 to 7 and chroma slots 0 to 3 for a top field).

The motion store holds per macroblock the list 0 vectors of the 16 4x4
blocks in luma4x4BlkIdx order (bytes 0 to 63, horizontal then vertical
as 16-bit values), the list 1 vectors (64 to 127), the list 0 and list 1
reference of each 8x8 block (bytes 128 to 131 and 132 to 135, each [4:0]
DPB index, [5] bottom field, [6] long-term, [7] valid), at byte 136 [0]
intra, [1] field macroblock and [2] macroblock of a field picture, and
the list 0 and list 1 reference indices of each 8x8 block (bytes 140 to
143 and 144 to 147, 255 where the list is unused), which spatial direct
needs for colZeroFlag. An intra or
concealed macroblock has byte 136 [0] set, bit 7 clear in its reference
bytes and 255 in its reference indices. Its vectors are not specified.
Only H.264 reference pictures write the motion store.

In interlaced streams the entry is placed by the macroblock's position in
the frame. The two macroblocks of an MBAFF pair in pair row y take
macroblock rows 2y and 2y+1, and macroblock (x, y) of a field picture
takes row 2y for a top field and 2y+1 for a bottom field, where the top
and bottom field macroblock of an MBAFF field pair sit. The two fields of
a frame therefore fill one motion store. A field macroblock (byte 136 [1]
set) holds its vertical vectors in field samples, its reference bytes
name fields and its reference indices count fields.

The row scratch is the hardware's own working storage for the upper-row
context and is written by H.264 and MPEG-4 pictures. Its size leaves room
for the records of both macroblocks of an MBAFF pair in every column. Its
contents are not specified.

With S_CFG.OUT_FMT tiled, a picture is written only to its DPB buffer.
With NV12 output it is written in raster form, inside the crop window
only, to D_OUT_LUMA and D_OUT_CHROMA with pitch D_OUT_PITCH, and to its
DPB buffer as well when D_CTRL.REFERENCE is set. Sample (X, Y) of the
crop window (relative to its top-left corner) is at
``D_OUT_LUMA + Y*pitch + X``, and the chroma pair of chroma sample (X, Y)
at ``D_OUT_CHROMA + Y*pitch + 2X`` (Cb, then Cr). The chroma plane has
``ceil(CROP_HEIGHT/2)`` rows of ``2*ceil(CROP_WIDTH/2)`` bytes. No byte
outside the window's rows and columns is written. A field picture writes
only the rows of its parity, luma row Y when CROP_Y + Y is even for a top
field and odd for a bottom field, and chroma row Y likewise by
CROP_Y/2 + Y, so the two fields of a frame complete one NV12 image. A monochrome picture writes 128 as
its chroma. JPEG pictures are written in raster form only, semi-planar at
their own sampling: the chroma rows hold interleaved Cb and Cr, with
ceil(CROP_HEIGHT/2) rows for 4:2:0 and CROP_HEIGHT rows otherwise, and 2X
bytes per pair column as for NV12 (4:4:4 rows are twice the luma width,
so D_OUT_PITCH must cover them). Gray JPEG pictures write luma only.

Writes go only to the stream's DPB buffers (entries below N_DPB, each
S_DPB_BYTES long), to ``[D_OUT_LUMA, D_OUT_LUMA + pitch*CROP_HEIGHT)``
and to ``[D_OUT_CHROMA, D_OUT_CHROMA + pitch*R)``, where R is the number
of chroma rows. A write burst outside them is
suppressed and the picture completes with FENCE_ERROR.

Reference pixels are read (ARID 4) only from the luma and chroma planes of
the stream's DPB buffers, and only from the macroblocks of the current
picture's size. Positions outside the picture read its edge samples. Each
read is a burst of 1 to 16 beats inside one macroblock. A reference that
names a DPB index not below N_DPB reads no memory, is served samples of
128 and completes the picture with FENCE_ERROR.

The block keeps a cache of reference samples. It is emptied each time the
scheduler commits to a picture, while no unit is busy and before the
picture starts. DPB buffers are assigned at open and rewritten only as
the target of a picture, so no cached sample outlives the reassignment
or the rewrite of its buffer, and a buffer is read afresh by the first
picture after either.

Decoding
--------

The hardware decodes everything from slice data down. H.264 slice data
is decoded from each entry's data address and bit offset up to the end of
its NAL unit. An entry whose first macroblock is at or beyond the
picture's macroblock count is skipped as an error as well. The emulation-prevention state at the data address follows
from the two bytes before it (the number of zero bytes that immediately
precede it), which the hardware reads, so a slice may start right after
zero bytes. Bytes below address 0 are not read and count as non-zero,
so a byte ``03`` is removed only when the two bytes before it lie at
address 0 or above and are both zero. Slice data at address 0 therefore
starts with no zero byte seen, and slice data at address 1 starts with
the byte at address 0 alone. For H.264, D_BS_ADDR and D_BS_LEN cover the NAL units of the
picture's slices, from the first byte of the first one to the last byte
of the last one, and every slice entry must lie inside that range. A slice entry whose first macroblock is not after the
current macroblock (the last macroblock decoded or concealed) is skipped
and counts as an error, so no macroblock is decoded twice.

Both builds take H.264 CAVLC and CABAC I, P and B slices of 4:2:0 and
monochrome frame pictures and, in streams with S_CFG.INTERLACED, of top
and bottom field pictures and MBAFF frames. Both builds also take
baseline JPEG pictures of every sampling. The full build (BUILD.MPEG2
set) also takes MPEG-2 Main profile I, P and B pictures, as frame
pictures and, in streams with S_CFG.INTERLACED, as top and bottom field
pictures. The field and dual-prime predictions of a frame picture read
the named fields of the reference in both buffer layouts. An MPEG-2 picture is decoded as 4:2:0 whatever D_CTRL.CHROMA
holds. A field picture's macroblock count is WIDTH_MBS x HEIGHT_MBS / 2,
a JPEG picture's is its MCU count, and that count applies wherever this
specification refers to the picture's macroblock count. A descriptor
that needs anything else completes with UNSUPPORTED without any write.
That covers MPEG-2 in the avc build, an MPEG-2 D picture (D_STD0[1:0]
3), MPEG-4, H.264 4:2:2 and 4:4:4, and TRANSFORM_BYPASS.

Validation
~~~~~~~~~~

A descriptor completes with DESC_ERROR, without any write, when:

* D_CTRL.STD differs from the stream's S_CFG.STD;
* WIDTH_MBS or HEIGHT_MBS is below 3 or above the stream's S_SIZE;
* TARGET_DPB is not below N_DPB (JPEG excepted), CONCEAL_REF_VALID is
  set and CONCEAL_REF_DPB is not below N_DPB, or D_COLOC is valid and its
  DPB index is not below N_DPB;
* a field or MBAFF structure is used in a stream without S_CFG.INTERLACED;
* a field picture or MBAFF frame (STRUCTURE 1, 2 or 3) has an odd
  HEIGHT_MBS;
* D_SLICE_COUNT is 0 or larger than the picture's macroblock count;
* D_BS_LEN is larger than the macroblock count times the maximum bytes
  per macroblock plus 1024;
* the crop window is empty or not inside the picture, or CROP_X or
  CROP_Y is odd;
* NV12 or JPEG output has D_OUT_PITCH below the row bytes or an
  address or pitch that is not 16-byte aligned;
* a JPEG descriptor has no quantisation or Huffman table (address 0),
  CROP_X or CROP_Y is not zero, the component count is not 1 for gray
  and 3 for the other samplings, or D_SLICE_COUNT is not 1;
* an MPEG-2 descriptor has STRUCTURE 3. D_QUANT and D_REFS are not
  checked. The matrices are read even from address 0, and a picture
  whose forward or backward index is not below N_DPB is decoded. It
  completes with FENCE_ERROR only if a prediction reads that reference,
  as described in Buffers in memory. Only the first entry of its slice
  list is read.

The maximum bytes per macroblock are 512 for H.264, MPEG-2 and MPEG-4 and
2048 per MCU for JPEG. The same limit bounds every start-code or marker
search.

Errors and concealment
~~~~~~~~~~~~~~~~~~~~~~

The parse stage checks every syntax element against its legal range, the
bits consumed against the end of the slice, and its own cycles per
macroblock against 4096 in CAVLC slices and 16384 in CABAC slices
(cycles in which its output is held by the next stage are not counted). A ``pcm_alignment_zero_bit`` of 1 and a
coefficient level outside [-32768, 32767] are syntax errors. A CABAC
slice ends when end_of_slice_flag is 1. The last bit that the arithmetic
decoder has read must then be the rbsp_stop_one_bit, and only zero bytes
or cabac_zero_words may follow the byte that holds it. The other bits of
that byte, and the bits between the terminate bin and the I_PCM samples,
are not checked, because libx264 sets one of them. An end_of_slice_flag
of 0 after the picture's last macroblock is an error. An intra prediction mode that needs samples which
are not available is also a syntax error. In P and B slices an mvd
component outside [-32768, 32767] and a ref_idx whose reference-table
entry is not valid are syntax errors too. A motion vector component outside
[-8192, 8191] quarter samples (the horizontal range that every level of
the standard allows) marks the picture CONCEALED, but its macroblock is
still predicted with the vector as computed and is not counted as
concealed. Temporal direct prediction
whose co-located reference has no list 0 index in the co-located map
(255) uses index 0. On an error it discards the rest of the slice,
conceals the macroblocks up to the first macroblock of the next valid
slice entry, or to the end of the picture, and completes the picture
with CONCEALED. Macroblocks that no slice covers are concealed the same
way, and a picture ending before its last macroblock is parsed also
counts as an error.

In a JPEG picture an invalid Huffman code, a coefficient index past 63,
an MCU that needs data beyond the next marker or the end address, an
RST marker other than the one that ends the current restart interval,
and EOI before the last MCU are errors, and so is an MCU that takes more
than 4096 cycles. A marker begins at the first of any fill bytes
(``FF``) in front of it, and two or more ``FF`` bytes followed by ``00``
end the data at their first byte as a marker does. Fill bytes in front
of the RSTn that ends a complete interval are not an error. Without
restart intervals every MCU from the failing one to the end of the
picture is concealed. With them the data is
discarded up to an RST marker that lies after the current MCU. With
``b`` the number of the restart interval after the current one, RSTn
starts interval ``b + ((n + 1 - b) mod 8)``, so a run of eight or more
lost markers resumes eight intervals early. The MCUs up to the first MCU
of that interval are concealed, and decoding resumes after the marker
with the DC predictors reset. An EOI, or the end address without a
marker, conceals every MCU to the end of the picture, and so does an
RSTn that names an interval after the last. Data after the last MCU, EOI
included, is not read.

A concealed macroblock has zero residual. With D_CTRL.CONCEAL_REF_VALID
it is a copy of the co-located macroblock of the concealment reference
(zero motion). Otherwise it is predicted with the Intra16x16 DC rule for
luma and the DC rule for chroma, where a neighbour is available when it
is inside the picture and already decoded (regardless of slice or
macroblock type, and a concealed macroblock counts as decoded), and 128
is used where none is. For MPEG-2 and JPEG
only the left neighbour is used. The loop filter treats a concealed
macroblock as an intra macroblock with its slice's QP and filter
controls. A slice whose entry or reference table cannot be used takes
the SliceQPY and filter controls of the last usable entry before it, or
QP 26 and filter controls 0 when no usable entry came before. For parsing and intra prediction of later macroblocks a
concealed macroblock is not available, and vector prediction treats
it as an unavailable neighbour.

An AXI error response (any response other than OKAY):

* on a ring, descriptor, slice-list or table read completes the picture
  at once with AXI_ERROR and nothing is written. A descriptor prefetched
  while another picture is decoding keeps the error until its own turn,
  so completions stay in ring order;
* on a slice-entry or reference-table read during decoding conceals that
  slice, and the picture completes with AXI_ERROR. The first four slice entries and the scaling table are read
  before the picture starts, so an error on them counts as a table
  error. A slice entry that lies outside D_BS_ADDR and D_BS_LEN, or whose
  end is not above its data address, is concealed the same way, and the
  picture completes with CONCEALED;
* on a slice-data, row-scratch, co-located or reference-pixel read, and on
  any write, marks the picture AXI_ERROR while decoding continues with the
  returned data.

Cycle bound
~~~~~~~~~~~

With the AXI slave's latency at most 300 cycles and each of its ready
signals high at least one cycle in four, every picture completes within
``5000*M + 100000`` cycles (``12000*M + 100000`` for a CABAC picture),
where ``M`` is its macroblock count, whatever the bitstream holds. The
CABAC figure follows from the standard's limit on bins per NAL unit and
the length limit of 512 bytes per macroblock. The time is counted from the later of the read of
its descriptor and the completion of the block's previous picture,
because a descriptor may be prefetched while another picture decodes.

Engine reset
------------

Writing ``CTRL.ENGINE_RESET`` stops the scheduler from starting pictures.
The AXI master lets every transaction finish, because AXI has no abort:
an AR or AW already presented stays until accepted, a write burst already
started is completed, and responses are taken until nothing is
outstanding. The pipeline and the scheduler's in-flight state are then
cleared. A picture in flight completes with ABORTED exactly once, in the
same cycle that advances its ring head. Descriptors that were only
prefetched are discarded. They stay in their rings and are decoded later.
Registers, DPB tables, rings, heads and completion FIFOs keep their
values, and APB stays available throughout with ``STATUS.ENGINE_RESET_BUSY``
set. An engine reset written while one is in progress has no further
effect. In the first cycle after ``ENGINE_RESET`` reads zero, the block
accepts APB accesses and starts pictures as usual.

Requests that meet
------------------

================================================= =================================================
Requests                                          Outcome
================================================= =================================================
S_TAIL written in the cycle a completion moves    both take effect, because each field has one
S_HEAD                                            writer
S_CPL_POP written in the cycle a record is pushed both take effect, but a pop of an empty
                                                  FIFO has none and the pushed record stays
CLOSE while a picture of the stream is in flight  the picture finishes normally, then the rest
                                                  of the ring completes with ABORTED
OPEN while closing                                ``pslverr``, nothing changes
configuration write while open or closing         ``pslverr``, nothing changes
CLOSE during an engine reset                      the picture in flight completes with ABORTED,
                                                  then the stream closes as usual
APB access during an engine reset                 served normally
engine reset with no picture in flight            clears the engine, no completion is posted
IRQ_STATUS clear in the cycle the bit is set      the bit stays set
================================================= =================================================

The order in which the scheduler serves streams, and the cycle in which a
doorbell is first seen, are free within the round-robin rule.

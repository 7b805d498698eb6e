Microarchitecture
=================

Hahndorf-VDEC is one macroblock pipeline shared by 16 streams. This
document gives the interfaces between its units: the records and
handshakes that every unit is built against. The records are packed
structs in ``hv_pkg``. What is seen at the block's ports and registers is
specified in the Interface Specification.

Conventions
-----------

Every unit runs on ``clk`` and the synchronised reset ``rst_n``. A
handshake is ``valid``/``ready``: a transfer happens in a cycle where both
are high, and once ``valid`` is raised neither ``valid`` nor the payload
may change until the transfer. Ports without ``ready`` are one-cycle
pulses that the receiver must always take. Signal names follow
``source_destination_meaning`` (for example ``vld_itq_coef_valid``).

Picture control
---------------

hv_cmd starts each picture with a one-cycle ``cmd_pic_start`` pulse. The
picture configuration ``cmd_pic_cfg`` (``pic_cfg_t``) is valid from that
cycle and stays stable until the next start, so units sample it when
they need it. Tables that the picture uses are written before the pulse
over the table-write bus (``cmd_tbl_wr_valid`` with ``tbl_wr_t``), which
has no ready and is taken by every unit that owns the named table.

``width_mbs`` and ``height_mbs`` always give the frame. A top or bottom
field picture (``structure`` ``PIC_TOP`` or ``PIC_BOTTOM``) is decoded as
a picture of ``height_mbs/2`` macroblock rows, and ``pic_mbs`` holds its
own count, ``width_mbs * height_mbs / 2``. hv_cmd requires an even
``height_mbs`` for a field picture and for an MBAFF frame (``PIC_MBAFF``,
whose ``pic_mbs`` is the frame's count), and everything that counts
macroblocks (the slice count check, the range of first_mb_in_slice,
concealment to the end of the picture and the completion count) uses
``pic_mbs``.

Every pipeline unit drives an ``idle`` output (``<unit>_cmd_idle``) that
is high when it holds no work of the current picture. hv_cmd completes a
picture when the writer has reported ``dbf_cmd_pic_done`` (the write
response of the picture's last write has been received), every unit is
idle and hv_mif reports no transaction outstanding. A pulse on
``mvp_cmd_error`` (a vector that does not fit ``mb_motion_t``) while a
picture is in flight completes it with CONCEALED, unless a status ranked
higher applies.

``cmd_eng_clear`` is a one-cycle pulse given after hv_mif has drained at
an engine reset. Every unit returns to its reset state on it, exactly as
after ``rst_n``, except hv_cmd's registers, context, rings and completion
FIFOs.

Tables and the picture start
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tables of the next picture are read while the current one decodes
and kept in a buffer of 144 beats (``u_fetch.u_tbl_ram``). The buffer has
room for one picture's tables, so the next picture's tables are requested
only after the start of the current one has read them out. Between
commit and ``cmd_pic_start`` hv_cmd writes them on the table-write bus,
one word a cycle in ascending order:

========== ============= ===================== =================================
Standard   ``table_id``  ``addr``              Source
========== ============= ===================== =================================
H.264      TBL_SCALING   0 to 55               bytes 0 to 223 of D_SCALING, or
                                               ``0x10101010`` when it is 0
MPEG-2     TBL_QUANT     0 to 31               the 128 bytes of D_QUANT
JPEG       TBL_QUANT     0 to 63               the 256 bytes of D_QUANT
JPEG       TBL_HUFF      0 to 511              the 2048 bytes of D_HUFF
========== ============= ===================== =================================

Word ``a`` of ``TBL_QUANT`` holds bytes ``4a`` to ``4a + 3`` of D_QUANT,
the lowest in ``data[7:0]``, so the MPEG-2 intra matrix lands in words 0
to 15 and the non-intra matrix in words 16 to 31. The JPEG words take
576 cycles, 520 more than the scaling table, and a switch to a JPEG
stream takes that much longer than one to an H.264 stream. The MPEG-2
matrices take 32 cycles. An error response on any
beat of the tables completes the picture with AXI_ERROR without a start
and without a word on the bus. Every picture writes its own tables, so a
unit never keeps the tables of a picture of another stream.

JPEG pictures
~~~~~~~~~~~~~

For a JPEG descriptor hv_cmd derives the MCU grid from the crop window
and the sampling in D_STD0: ``width_mbs`` is CROP_WIDTH divided by the
MCU width (16 for 4:2:0 and 4:2:2, 8 otherwise) and rounded up,
``height_mbs`` is CROP_HEIGHT divided by the MCU height (16 for 4:2:0, 8
otherwise) and rounded up, and ``pic_mbs`` is their product, which is
also the length limit's count and the completion count. D_SIZE is only
checked against S_SIZE and the crop window. ``chroma`` is the sampling,
``jpeg`` holds D_STD0 to D_STD2, and ``out_fmt`` is ``OUT_NV12`` (raster).
The H.264 fields are zero: ``structure`` is ``PIC_FRAME``, and
``interlaced``, ``is_reference``, ``cabac``, the transform, prediction
and weighting flags, the QP offsets, ``conceal_ref_valid``,
``col_valid``, ``target_dpb``, ``target`` and ``field_poc_delta`` are 0
whatever the descriptor holds.

The write fence of a JPEG picture has no DPB range (``dpb_valid`` is 0).
Its luma range is D_OUT_PITCH times CROP_HEIGHT bytes from D_OUT_LUMA,
and its chroma range D_OUT_PITCH times R bytes from D_OUT_CHROMA, where
R is 0 for gray, CROP_HEIGHT/2 rounded up for 4:2:0 and CROP_HEIGHT for
4:2:2 and 4:4:4. The one slice entry is offered with slice type I,
``first_mb`` 0 and its other fields as read, so it never loads a
reference table.

MPEG-2 pictures
~~~~~~~~~~~~~~~

hv_cmd takes MPEG-2 descriptors only when ``AVC_BUILD`` is 0. In the avc
build a valid one completes with UNSUPPORTED, and so does a D picture in
either build. ``mpeg2`` of ``pic_cfg_t`` is filled from the descriptor
as follows:

====================================== ====================================
Field                                  Source
====================================== ====================================
``coding_type``                        ``SLICE_I``, ``SLICE_P`` or
                                       ``SLICE_B`` for D_STD0[1:0] of 0, 1
                                       or 2
``intra_dc_precision``                 D_STD0[3:2]
``q_scale_type`` to ``second_field``   D_STD0[4] to D_STD0[10], in the
                                       order of the record
``f_code[s][t]``                       the 4 bits of D_STD0 from bit
                                       16 + 8s + 4t
``forward_dpb``                        D_REFS[4:0]
``backward_dpb``                       D_REFS[12:8]
====================================== ====================================

``structure``, ``interlaced``, ``is_reference``, ``target_dpb``,
``target``, the concealment reference, the output and crop fields and the
write fence are set as for an H.264 picture. ``chroma`` is
``CHROMA_420`` whatever D_CTRL.CHROMA holds. The H.264 coding fields
(``cabac``, the transform, prediction and weighting flags, the QP
offsets, ``col_valid``, ``col_dpb``, ``col_bottom`` and
``field_poc_delta``) and ``cmd_mvp_poc`` are 0, and ``mpeg2`` is 0 in
every picture of another standard.

Whatever D_SLICE_COUNT holds within its limits, hv_cmd reads the first
entry of the list only and offers it as the JPEG entry is offered, with
slice type I, ``first_mb`` 0 and ``last`` set, so E_SLICE[7:2] reaches
the parse stage as ``slice_qp``. D_SCALING and D_HUFF are not read.
hv_cmd does not compare ``forward_dpb`` and ``backward_dpb`` with N_DPB.
A fetch command of hv_mvp_m2 that names such an index is answered by
hv_mcf with samples of 128 and ``mcf_cmd_dpb_error``, so a picture
completes with FENCE_ERROR only when one of its predictions reads the
reference.

Slices and slots
----------------

The parse stage takes slices in list order on ``cmd_vld_slice_valid``,
``vld_cmd_slice_ready`` and ``cmd_vld_slice`` (``slice_cmd_t``). Each
carries the slot that hv_cmd loaded for it, the slice number (its index
in the slice list), ``last`` for the final entry of the list and
``entry_error`` when the entry's read returned an AXI error. hv_cmd holds
four slots and offers the next slice only when a slot is free.

A slot returns to hv_cmd exactly once. When the slice produced at least
one macroblock record, hv_dbf frees it (``dbf_cmd_slot_free_valid`` and
``dbf_cmd_slot_free``) after filtering the record marked
``last_in_slice``. When the slice produced no record (an entry skipped
because its first macroblock is not after the current one), the parse
stage frees it on ``vld_cmd_slot_free_valid``. Both may pulse in the same
cycle. Records of concealed macroblocks in a gap between slices take the
slot of the slice before the gap, or of the slice after it when the gap is
at the start of the picture. A concealed record carries its slot's
SliceQPY and filter controls, DC modes and a CBP of zero. A slot whose
slice entry or reference table could not be used keeps the SliceQPY and
filter controls of the last usable entry before it, or QP 26 and filter
controls 0 when no usable entry came before. Because a gap at
the start of the picture takes the next slice's number, consumers treat
``MB_CONCEAL`` as unavailable by its kind, not by its slice number.

Reference tables
~~~~~~~~~~~~~~~~

A slice claims the lowest free slot as it leaves hv_cmd's staging
register. In the cycle after the claim hv_cmd pulses
``cmd_mvp_slice_valid`` with the slot and the slice's ``slice_cmd_t``, for
every slice type, so hv_mvp holds the slot's slice type and direct mode
before any macroblock of the slice. A P or B slice whose entry is usable
then has its reference table loaded into the slot, and it is offered to
the parse stage only after the last word of the table has been written.
I slices and entries with ``entry_error`` load nothing.

The loader (``hv_cmd_ref``) reads the lists (words 0 to 127), the
denominators and the co-located map (words 384 to 415) and, for a slice
with explicit weights, the weights (words 128 to 383). A slice has
explicit weights when it is a P slice of a picture with
``weighted_pred``, or a B slice of a picture with ``weighted_bipred_idc``
1. The weights of other slices are never read by hv_vld or hv_mvp, so
the values left in the slot do no harm. The table is read in bursts of
up to 16 beats through hv_cmd's own read client, the bursts of the
picture in flight ranking after its slice entries and before the
prefetch of the next picture. Beats are placed in a 32-beat buffer, and a
burst is requested only when the buffer has room for all of its beats, so
two bursts can be outstanding while words are sent. The words leave one
per cycle in ascending order on the reference-table write bus
(``cmd_ref_wr_valid`` with ``ref_tbl_wr_t``), which hv_vld and hv_mvp both
take. One table is loaded at a time, and the next slice's table is loaded
while the previous slice waits to be offered or is being decoded.

A read error on the table sets ``entry_error`` of the slice, so the parse
stage conceals it, and the picture completes with AXI_ERROR. The words
are still written. A picture end or engine clear stops the loader, and
the beats still returning are dropped like those of the slice entries.

Macroblock records
------------------

Exactly one record per macroblock of the picture passes every stage, in
decoding order. A stage first sends the data blocks of a macroblock and
then its record, so the receiver switches its ping-pong bank on the
record. The ``*_sent`` masks of the record name the blocks that were
sent; every other block is zero.

============== ==================== ============================== ===========================
Link           Record               Data blocks                    Block indices
============== ==================== ============================== ===========================
vld to itq     ``mb_syn_t``         ``coef_blk_t``, 16 levels      0-15 luma 4x4, 16 luma DC,
                                                                   17/18 Cb/Cr DC, 19-22 Cb AC,
                                                                   23-26 Cr AC
itq to ipred   ``mb_res_t``         ``res_blk_t``, 16 residuals    0-15 luma, 16-19 Cb, 20-23 Cr
ipred to dbf   ``mb_rec_t``         ``pix_blk_t``, 16 samples      0-15 luma, 16-19 Cb, 20-23 Cr
============== ==================== ============================== ===========================

Luma 4x4 blocks use the standard's ``luma4x4BlkIdx`` order, and so do
the per-block fields of the records (``luma_nz``, ``intra_modes`` and the
blocks of ``mb_motion_t``). Values in a
block are in raster order, index ``4*row + column``. An 8x8 transform
block ``b8`` travels as blocks ``4*b8`` to ``4*b8+3``, each holding one
4x4 quadrant of the 8x8 raster in the same order as ``luma4x4BlkIdx``
(top left, top right, bottom left, bottom right). A DC block holds the DC
levels in raster order of the DC array (4x4 for luma, index 0 to 3 for
the 2x2 chroma array). Chroma AC blocks hold the level of position 0 as
zero.

Levels are 16-bit signed (``COEF_W``). Residuals are 9-bit signed and
saturated to [-256, 255], which gives the same clipped reconstruction as
the unsaturated value. I_PCM samples travel as levels and pass hv_itq
unchanged as residuals, and hv_ipred reconstructs them with a zero
prediction. A concealed macroblock (``MB_CONCEAL``) sends no coefficient or residual
blocks. hv_ipred sends all 24 pixel blocks of every macroblock, so
``mb_rec_t`` has no mask.

``mb_info_t`` travels with every record. The parse stage fills it:
``intra_modes`` holds the derived ``Intra4x4PredMode`` per 4x4 block, or
the ``Intra8x8PredMode`` repeated over the four blocks of each 8x8 block.
``qp_y`` is QPY of the macroblock (for I_PCM the running QPY, and hv_dbf
applies the rule that an I_PCM macroblock filters with QP 0). The
``*_nz`` flags are the standard's "contains non-zero transform coefficient
levels" per 4x4 block as the loop filter's bS rule reads them. For an
Intra16x16 macroblock a flag is set when the block has AC levels or the
luma DC block has any level, and for I_PCM every flag is set. For an 8x8
transform block all four flags of the block carry the OR of the block.

JPEG MCUs
~~~~~~~~~

A JPEG picture passes the pipeline one MCU per record, so ``mb_x``,
``mb_y``, ``width_mbs``, ``height_mbs`` and ``pic_mbs`` count MCUs of the
grid that hv_cmd derives from the crop window and ``chroma`` (the
sampling). The fields are wide enough for the 512 columns, 288 rows and
147,456 MCUs of a 4096x2304 4:4:4 picture. Every 8x8 block of an MCU
takes the place of one 8x8 block of a 4:2:0 macroblock, so the block
indices of the record table apply unchanged:

=========== ========== ================== ===================================
Sampling    MCU        Luma blocks        Chroma blocks
=========== ========== ================== ===================================
gray        8x8        ``b8`` 0           none
4:2:0       16x16      ``b8`` 0 to 3      Cb and Cr, one 8x8 block each
4:2:2       16x8       ``b8`` 0 and 1     Cb and Cr, one 8x8 block each
4:4:4       8x8        ``b8`` 0           Cb and Cr, one 8x8 block each
=========== ========== ================== ===================================

An 8x8 luma block ``b8`` travels as coefficient and residual blocks
``4*b8`` to ``4*b8+3`` as for the H.264 8x8 transform. The 8x8 Cb block
travels as coefficient blocks 19 to 22 (position 0 of block 19 holds its
DC level) and residual and pixel blocks 16 to 19, and Cr as 23 to 26 and
20 to 23, each as four 4x4 quadrants in the order top left, top right,
bottom left, bottom right. A 4:2:2 chroma block covers the 16x8 MCU at
half the horizontal rate, so its pixel blocks are 8 samples wide and 8
rows high like the others.

The record's ``kind`` is ``MB_INTRA_DCT``. The parse stage sends
quadrant 0 of every 8x8 block of the MCU, because every block carries a
DC level, and the other quadrants when they hold a non-zero level. Levels
are in natural order, dezigzagged by the parse stage, and ``slice_num``
is the number of the restart interval (0 for the first). hv_itq
dequantises with the table that ``jpeg.quant_table`` names for the
block's component, transforms with the 8x8 IDCT and saturates to
[-256, 255]. hv_ipred predicts every sample of an ``MB_INTRA_DCT`` block
as 128 in JPEG pictures, which is the level shift, and as 0 in MPEG-2
and MPEG-4 pictures, and the residual of an unsent block is zero. A
concealed MCU (``MB_CONCEAL``) is predicted by the DC rule from the last
column of its left neighbour in each component, 128 where there is
none. JPEG pictures use
neither the row scratch nor the motion store: hv_nbr answers every
upper-row request as unavailable without a read and takes no write, and
hv_dbf passes the samples to the writer unfiltered.

The JPEG fields of ``pic_cfg_t`` (``jpeg_cfg_t``) come from D_STD0 to
D_STD2. The quantisation and Huffman tables are written over the
table-write bus before ``cmd_pic_start`` with ``TBL_QUANT`` (words 0 to
63) and ``TBL_HUFF`` (words 0 to 511). Word ``a`` holds bytes ``4a`` to
``4a + 3`` of the table in memory, the lowest in ``data[7:0]``.

MPEG-2 macroblocks
~~~~~~~~~~~~~~~~~~

An MPEG-2 picture passes the pipeline one macroblock per record, in the
macroblock grid of the picture (of the field in a field picture), and
its blocks travel as the 8x8 blocks of a JPEG 4:2:0 MCU: luma ``b8`` 0
to 3 in raster order as coefficient blocks ``4*b8`` to ``4*b8+3``, Cb as
19 to 22 and Cr as 23 to 26, each as four 4x4 quadrants. An 8x8 block is
coded when its quadrant 0 is sent, and its other quadrants are sent when
they hold a non-zero level. The parse stage applies the zigzag or
alternate scan, so levels are in natural order. The level at position 0
of an intra block is ``dct_dc_pred`` plus the DC differential, before
the multiplication by the DC multiplier, and every other level is the
signed value of the coefficient table or escape.

The fields of ``mb_info_t`` and ``mb_inter_syn_t`` carry the MPEG-2
syntax as follows. Fields that the table does not name are zero.

=============================== ==================================================================
Field                           MPEG-2 content
=============================== ==================================================================
``kind``                        ``MB_INTRA_DCT`` for intra macroblocks, ``MB_P`` or ``MB_B``
                                for other coded or uncoded macroblocks of P and B pictures,
                                ``MB_P_SKIP`` or ``MB_B_SKIP`` for skipped macroblocks,
                                ``MB_CONCEAL``
``qp_y``                        quantiser_scale_code (1 to 31)
``cbp``                         bit ``b`` set when block ``b`` is coded (0 to 3 luma, 4 Cb, 5 Cr)
``dct_field``                   dct_type, field DCT of a frame picture
``slice_num``                   number of the slice in the picture, 0 for the first slice found,
                                not specified for ``MB_CONCEAL`` records
``first_in_slice``              first macroblock after a slice header
``partition``                   frame_motion_type (1 field, 2 frame, 3 dual prime) in frame
                                pictures, field_motion_type (1 field, 2 16x8, 3 dual prime) in
                                field pictures, as the standard infers it where it is not coded,
                                0 in intra macroblocks
``sub_type[0][0]``              macroblock_motion_forward as coded, 0 for a P macroblock without
                                forward motion
``sub_type[0][1]``              macroblock_motion_backward
``sub_type[0][2]``              an intra macroblock with concealment motion vectors
``ref_idx_l0[r]``               motion_vertical_field_select[r][0]
``ref_idx_l1[r]``               motion_vertical_field_select[r][1]
``mvd_l0[r]``, ``mvd_l1[r]``    forward and backward vector ``r`` as the coded difference
                                (``delta`` of the standard, horizontal in component 0), before
                                prediction and range wrap
``mvd_l0[2]``                   dmvector (each component -1, 0 or 1)
=============================== ==================================================================

The parse stage keeps the DC predictors and hv_mvp keeps the motion
vector predictors, which it updates from the record sequence with the
standard's reset rules (a slice start, an intra macroblock without
concealment vectors, a skipped macroblock or one without forward motion
in a P picture). A skipped macroblock of a P picture is predicted with a
zero vector from the forward reference, in the same field parity in a
field picture, and one of a B picture with the vectors and directions
of the previous macroblock. hv_mvp sends the fetch and prediction
commands (``PRED_MPEG`` or ``PRED_DUAL_PRIME``) as for H.264 and an
``mb_motion_t`` of zero, because MPEG-2 pictures are not filtered. In
the second field of a frame (``mpeg2.second_field``) a P field
prediction whose field_select names the parity opposite to the current
field reads the first field from ``target_dpb``, and so does the
opposite-parity prediction of dual prime there. Every other forward
prediction reads ``forward_dpb`` and every backward one ``backward_dpb``.

hv_itq dequantises the blocks of ``MB_INTRA_DCT`` with the intra and the
others with the non-intra matrix (``TBL_QUANT`` words 0 to 15 and 16 to
31, so tables 0 and 1 of the JPEG layout), applies the mismatch control
to every coded block, transforms with the 8x8 IDCT and saturates to
[-256, 255]. hv_ipred predicts ``MB_INTRA_DCT`` as 0 and adds the
residual to the inter prediction otherwise. With ``dct_field`` set, row
``r`` of luma blocks 0 and 1 goes to macroblock row ``2r`` and row ``r``
of blocks 2 and 3 to row ``2r+1``. A concealed macroblock is copied with
a zero vector from the concealment reference when the descriptor names
one (the same parity in a field picture), as the interface specification
states for every standard, and is otherwise predicted by the DC rule of a concealed JPEG MCU from the last column of
its left neighbour. MPEG-2 pictures use no row scratch and no motion
store. hv_nbr answers as for JPEG but offers no motion bundle (Upper-row
context), and hv_dbf passes the samples unfiltered to the writer, which
writes them tiled into the target buffer, field-separated in interlaced
streams with a field picture on the rows of its parity, and in NV12 form
when the stream asks for it.

The MPEG-2 fields of ``pic_cfg_t`` (``mpeg2_cfg_t``) come from D_STD0
and D_REFS, and the matrices are written with ``TBL_QUANT`` before
``cmd_pic_start``.

Bitstream fetch
---------------

The parse stage starts the fetch of each slice with
``vld_bsf_start_valid``, ``bsf_vld_start_ready`` and ``bsf_start_t``:
byte address and bit offset of the first bit, the byte address one past
the end of the NAL unit (or of the picture data) and the unstuffing mode.
hv_bsf drops everything it holds and every read response still
outstanding from the previous start.

hv_bsf holds the next RBSP bits in a registered window of four 32-bit
words, ``bsf_vld_win`` (``bsf_win_t``), and the parse stage holds its
own bit offset into that window in hv_vld_bits. The window is refilled
only in whole words, so its contents never depend on a consume. The
offset is sent back as ``vld_bsf_offset`` straight from its register.
When bit 5 of the offset is set, hv_bsf drops the first word in that
cycle and hv_vld_bits subtracts 32 from the offset before it adds the
bits consumed. A consume therefore closes its loop inside hv_vld: the
offset register, the selection of the view at the offset, the decoder's
code length and a 6-bit addition back into the offset.

==================== ===== ===================================================
Field                Width Meaning
==================== ===== ===================================================
``bits``             128   the window, MSB first, zero in words not held
``zeros``            96x5  leading zeros in the 16 bits from each window
                           position, 16 when all are zero
``words``            3     whole words held, 0 to 4
``restart``          1     the window was emptied in the previous cycle, the
                           offset restarts at ``restart_offset``
``restart_offset``   3     bit offset of the first bit in the first byte
``left``             17    RBSP bits from window position 0 to the end,
                           saturated, zero when ``past_end``
``left_low``         1     ``left`` is below 64
``left_exact``       1     ``left`` counts the removed bytes (end known)
``past_end``         1     window position 0 lies past the end
``tail_near``        1     the stop bit lies at window position ``tail_pos``
``tail_pos``         6     window position of the stop bit
==================== ===== ===================================================

A drop is ignored in the cycle of ``restart``, because the offset still
holds its value from before the restart. The end-of-data fields are
registered with the window from the count of dropped words, one cycle
after the consume, and hv_vld_bits compares them with its offset.

hv_vld_bits presents the view of the 64 bits from the offset as
``bsf_view_t`` to the decoders, which consume ``n`` bits (1 to 32) with
a valid view. The view is valid when at least 32 bits from the offset
are held. Beyond the end, zeros are shifted in and ``overrun`` is set
once a consumed bit lies past the end, so a consumer never waits. In
JPEG mode the first marker after the window start (``FF`` followed by a
byte other than ``00``) ends the data in the same way, and ``left``
counts the bits up to its ``FF``.
``bit_pos`` is the bit position inside the current byte, ``bits_left``
the RBSP bits left to the end (exact when ``bits_left_exact``), and
``trailing`` is high when the rest of the NAL unit is exactly one ``1``
followed by zeros (``more_rbsp_data()`` is false). ``ue_len``,
``ue_value`` and ``se_value`` decode the Exp-Golomb code at the head of
the view. ``ue_valid`` is low when the code has 16 or more leading
zeros, which no element of slice data may use.

``zeros`` of the view holds, for each of its first 32 positions, the
number of leading zeros in the 16 bits that start there, so the prefix of
a code behind another one is found by a select instead of a count. A
count is exact when its one lies in the 32 known bits. Bits of words not
yet held read as zero and can only make a count longer, which never
changes a code that ends within the first 32 bits.

A start flushes hv_bsf in the cycle it is taken and launches the new
fetch two cycles later, so the address arithmetic is registered before
it is used. The view stays invalid in between.

The data passes four blocks in turn. hv_bsf_fetch reads beats into a
64-beat prefetch buffer, hv_bsf_unstuff removes the emulation prevention
or stuffing bytes and delivers one word of up to four bytes per cycle,
hv_bsf_scan keeps a history of the last 32 of those bytes and searches
them for markers, and hv_bsf_window packs them into whole words and
appends one word per cycle while it holds fewer than four.

The fetch starts two bytes before the data address to learn the
emulation-prevention state. Below address 0 it starts at address 0, and
the bytes before address 0 count as non-zero (and not ``FF``), so no
byte is removed because of them.

Marker search
~~~~~~~~~~~~~

MPEG-2, MPEG-4 and JPEG data is fetched in ``BSF_MODE_RAW`` or
``BSF_MODE_JPEG`` with one start for the whole picture, and the parse
stage finds slices, video packets and restart intervals by searching.
It raises ``vld_bsf_search_valid`` for one cycle with a
``bsf_search_t`` (package ``hv_bsf_pkg``) in a cycle where the view is
valid and nothing is consumed. hv_bsf skips data from the view position
until it finds the marker or reaches the end address, then pulses
``bsf_vld_found_valid`` with a ``bsf_found_t``. The view is invalid from
the cycle after the request until after the result, and it becomes
valid again at the resume point a few cycles after the result. A new
start, ``cmd_pic_start`` or ``cmd_eng_clear`` drops a search in flight
without a result.

========================= ====== ===============================================
Signal                    Width  Meaning
========================= ====== ===============================================
``vld_bsf_search_valid``  1      search request, a pulse
``search.kind``           2      ``bsf_find_e``, the marker to find
``search.zeros``          5      zero bits before the one of a resync marker,
                                 16 to 22 (16 + fcode - 1)
``search.keep``           1      resume at the first bit of the marker instead
                                 of the first bit after it
``bsf_vld_found_valid``   1      search result, a pulse
``found.found``           1      a marker was found before the end address
``found.code``            8      the byte after ``00 00 01`` or after ``FF``,
                                 zero for a resync marker or when not found
========================= ====== ===============================================

=================== =========================================== =======
Kind                Marker                                      Aligned
=================== =========================================== =======
``BSF_FIND_START``  ``00 00 01 xx`` with any ``xx``             byte
``BSF_FIND_SLICE``  ``00 00 01 xx`` with ``xx`` from 01 to AF   byte
``BSF_FIND_RESYNC`` at least ``zeros`` zero bits, then a one    bit
``BSF_FIND_JPEG``   ``FF xx`` with ``xx`` neither 00 nor FF     byte
=================== =========================================== =======

The first marker in stream order is reported. A byte-aligned marker must
begin on a byte boundary at or after the head, and every zero of a
resync marker must lie at or after the head. A resync marker is taken to
begin ``zeros`` bits before its one, so a longer run of zeros leaves its
first zeros in front of the marker, and a start code is also a resync
marker. The window resumes either after the marker (the ``xx`` byte or
the one bit) or, with ``keep``, at its first bit, which is the last
``zeros`` bits of the run for a resync marker. JPEG fill bytes need no
special handling because the marker is the last ``FF`` of the run.

The search reads no byte at or beyond the end address. A marker cut by
the end address is not found, and when no marker is found the window
resumes at the end of the data with ``bits_left`` zero. A JPEG search
without ``keep`` from beyond the marker that ends the view starts at that
marker.

In JPEG mode the marker test is made on the stored bytes. hv_bsf_unstuff
flags every kept byte whose stored predecessor was a removed ``00``, and
such a byte never completes a marker. An ``FF`` of entropy-coded data is
therefore never taken for a marker, and a marker is never removed as
stuffing.

The search takes one word per cycle, so when memory keeps up it skips
four bytes per cycle.

hv_bsf receives 128-bit beats in both builds, because hv_mif joins the
64-bit beats of the avc build into internal words. A marker split across
a 64-bit AXI beat therefore reaches hv_bsf at bytes 7 and 8 of a word.
``unit_bsf`` finds JPEG markers at every byte offset of a beat, across
128-bit beats, 64-bit beats and 32-bit words, behind fill bytes, with every
code of RST0 to RST7 and EOI, and with the end address inside a marker.
Its JPEG views end at the first marker after the window start, and
scan data that starts with a ``00`` byte is placed at addresses 0 and 1,
where no byte in front of it can make that byte stuffing.

Search pipeline
~~~~~~~~~~~~~~~

hv_bsf_scan keeps the last 24 bytes taken from hv_bsf_unstuff and their
removal flags. A request flushes the window and rewinds to the byte under
the head, which always lies in the history because the window holds at
most 12 bytes. The replayed bytes and then new words pass three stages:

#. an eight-byte context register takes the new word, with the bits
   before the head forced to one and their bytes marked invalid,
#. every byte of the word is tested as the last byte of a marker and
   every bit as the one of a resync marker, and the oldest hit is kept,
#. the resume point is the end of the word less the hit's distance
   back, in bits.

The resume point then sets the replay depth into the history and the
raw bit count given to the window, which is relaunched there exactly as
after a start.

Data-partitioning cursors
~~~~~~~~~~~~~~~~~~~~~~~~~

The window and the history hold one cursor. MPEG-4 data partitioning
reads a video packet from three positions: the motion or DC partition,
the texture partition after the marker, and the end of the packet for
reversible VLC. They can be added as three head positions in
hv_bsf_scan, with a cursor select beside the consume. A switch saves the
current head and relaunches the window at the other one through the
path a search result uses. A position that has left the history is
fetched again, which in ``BSF_MODE_RAW`` is at the start address plus
the head's byte count because no byte is removed.

Upper-row context
-----------------

hv_nbr keeps four classes of upper-row context (syntax, unfiltered rows,
filtered rows and motion). For each class the producing stage writes one
record per macroblock in decoding order, and the consuming stage reads
one bundle per macroblock in decoding order.

======== ============= ============= ======================== =================
Class    Record        Producer      Consumer bundle          Bits per record
======== ============= ============= ======================== =================
syntax   ``nbr_syn_t`` hv_vld        ``nbr_syn_up_t``         512
unfilt.  ``nbr_unf_t`` hv_ipred      ``nbr_unf_up_t``         1024
filtered ``nbr_flt_t`` hv_dbf        ``nbr_flt_up_t``         2048
motion   ``nbr_mot_t`` hv_mvp        ``nbr_mot_up_t``         512
======== ============= ============= ======================== =================

The write ports are ``<producer>_nbr_<class>_wr_valid``, ``_ready`` and
the record, and the read ports ``nbr_<consumer>_<class>_up_valid``,
``_ready`` and the bundle. A bundle for macroblock (x, y) carries the
record of (x, y-1) and, for the syntax, unfiltered and motion classes, of
(x+1, y-1). The motion bundle also carries the record of (x-1, y-1),
because vector prediction replaces an unavailable C by D. Each record
comes with an availability flag that is low outside the picture, and the
record is then zero. Availability by slice is decided by the consumer
from the slice numbers in the records. A bundle is delivered once the
records it carries have been written, and hv_nbr waits for no other
record. The above-left record is the previous bundle's above record, so
it never delays a bundle.

In JPEG pictures (``standard`` ``STD_JPEG``) hv_nbr neither reads nor
writes the row scratch. From the second cycle after ``cmd_pic_start``
each class offers ``pic_mbs`` bundles, every one with its availability
flags low and its records zero, and every write is taken in the cycle it
is offered and dropped. The motion store and the co-located reads stay
idle, whatever ``is_reference`` and ``col_valid`` hold.

MPEG-2 pictures (``STD_MPEG2``) are answered in the same way, except that
the motion class offers no bundle at all, because hv_mvp neither takes a
motion bundle nor writes a motion record in them. A motion record offered
all the same is taken and dropped. The other classes offer ``pic_mbs``
bundles, which is the macroblock count of the field in a field picture.
The bound checker asserts that no memory request is made in JPEG and
MPEG-2 pictures and that ``nbr_mvp_mot_up_valid`` stays low in MPEG-2
pictures. ``make unit_nbr`` runs seven MPEG-2 pictures between its H.264
and JPEG pictures (frames, top and bottom fields, widths of 1 to 256
macroblocks, one cut by an engine clear) with ``is_reference`` and
``col_valid`` set. Every bundle must be empty, the motion class must stay
silent, every write must be taken in the cycle it is offered, no memory
request may be made. The H.264 pictures that follow them are checked as
usual.

A record holds the bottom of a macroblock (or, in MBAFF frames, of a
macroblock pair) as the consumer needs it:

* syntax: macroblock kind, slice number, 8x8 transform flag, CBP, chroma
  prediction mode, the total-coefficient counts of the bottom luma blocks
  (``luma4x4BlkIdx`` 10, 11, 14, 15) and bottom chroma AC blocks (2 and 3 of
  each component's 2x2 array), the
  prediction modes of the bottom luma blocks, and room for the CABAC
  fields. For an I_PCM macroblock the counts are 16.
* unfiltered: the last luma row and the last chroma row
  (``luma_last``, ``chroma_last``, with Cb sample i in byte 2i and Cr
  sample i in byte 2i+1), the rows above them (``luma_prev``,
  ``chroma_prev``), kind, slice number and field flag. hv_ipred writes
  ``kind_prev`` as zero.
* filtered: luma rows 24 to 31 and chroma rows 12 to 15 of a pair, or in
  other pictures luma rows 12 to 15 in entries 4 to 7 and chroma rows 4
  to 7 in entries 0 to 3, together with QPY, kind, slice number, 8x8
  transform flag, and the non-zero flags and motion of the bottom 4x4
  blocks from left to right (``luma4x4BlkIdx`` 10, 11, 14, 15). hv_dbf writes the record of a macroblock
  after the left edge of its right neighbour has been filtered, so it is
  final except for the rows that the top edge of the macroblock below
  changes.
* motion: kind, slice number, field and bottom flags, and for the bottom
  4x4 blocks from left to right and both lists the used flag, the
  reference index and the vector.

MBAFF pairs
~~~~~~~~~~~

In MBAFF frames hv_nbr walks the macroblocks in pair order, the top
macroblock and then the bottom one, pair by pair. The producers write one
record per macroblock. For the syntax and unfiltered classes hv_nbr
stores one record per pair, which is the bottom macroblock's record with
fields of the top macroblock merged in, and for the filtered and motion
classes it stores both records. Both macroblocks of a pair receive the
bundle of the pairs above.

The unfiltered pair record holds pair rows 30 and 31 in frame order.
Row 31 is the bottom macroblock's last row in either structure. Row 30 is
the top macroblock's last row in a field pair and the bottom macroblock's
``luma_prev`` in a frame pair, and ``kind_prev`` is the kind of the
macroblock that holds it. Chroma rows 14 and 15 follow the same rule.

======================== ======================== ========================
Pair record field        Frame pair               Field pair
======================== ======================== ========================
``luma_last``            bottom, row 15           bottom, row 15
``luma_prev``            bottom, row 14           top, row 15
``chroma_last``          bottom, row 7            bottom, row 7
``chroma_prev``          bottom, row 6            top, row 7
``kind``                 bottom                   bottom
``kind_prev``            bottom                   top
======================== ======================== ========================

The syntax pair record carries the top macroblock's CABAC fields in
``cabac.pair_top`` and its other fields (``nbr_syn_top_t``: kind, 8x8
transform flag, CBP, chroma prediction mode, counts, prediction modes and
coded flags of the bottom blocks) in ``cabac.pair_top_syn``. The slice
number and field flag are those of the pair.

The filtered and motion classes keep both records of a pair as they are
written, the top one just before the bottom one, so their rows hold 2 W
records in MBAFF frames. Records reach the row scratch in decoding order
in either case, and the merged bursts, the scoreboard and the
write-behind buffer work on the record stream as in other pictures. The
bundle loads the records it carries in that order. The filtered bundle
delivers the bottom record of the pair above in ``above`` and the top
record in ``above_top``. The motion bundle delivers the bottom records in
``above``, ``above_right`` and ``above_left`` and the top records of the
same pairs in ``above_top``, ``above_right_top`` and ``above_left_top``.
The top records follow the availability of the bottom ones and are zero
in other pictures.

A consumer reads the row above each macroblock from the pair records by
the rules of ITU-T H.264 clause 6.4.12.2. The row above the bottom
macroblock of a frame pair is the last row of its own top macroblock,
which the consumer keeps itself.

========================= ================= =====================
Current macroblock        Row of B and C    Row of D
========================= ================= =====================
frame pair, top           31                31
frame pair, bottom        own top, row 15   row 15 of the left pair
field pair, top           30                30
field pair, bottom        31                31
========================= ================= =====================

C is not available to the bottom macroblock of a frame pair.

In frame and field pictures the records are stored as they are written,
and ``kind_prev`` stays zero.

The records are stored bit for bit in the row scratch, one row of
records per class, and a read is issued only after the record it returns
has been written and its write response received, unless the record is
still in hv_nbr's write-behind buffer, in which case it is served from
there. With ``W`` the picture width in macroblocks, the rows are placed
in the row scratch as follows:

======== ======================= ===================
Class    Byte offset of the row  Bytes per column
======== ======================= ===================
filtered 0                       512
unfilt.  512 W                   128
syntax   640 W                   64
motion   704 W                   128
======== ======================= ===================

Outside MBAFF frames the filtered and motion rows use their first 256 W
and 64 W bytes. Keeping the pair's records side by side, rather than in a
second row, keeps each row one contiguous stream of records, so no class
needs a second write or read pointer.

Motion store and co-located motion
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

hv_nbr writes every ``mot_store_t`` that hv_mvp delivers on
``mvp_nbr_store`` to the motion area of the current picture
(``target.motion``). Macroblock (x, y) goes to ``target.motion + 256 m``
with ``m = y*W + x``, so consecutive macroblocks of a frame picture are
consecutive entries, and the two macroblocks of an MBAFF pair go to rows
2y and 2y+1. An entry is written whole in one 16-beat burst, or in two
8-beat bursts when it crosses a 4 KB boundary, which can happen because
the motion area is only 128-byte aligned when ``N`` is odd. One entry
already fills the longest burst, so entries are not merged. Records of
pictures that are not H.264 reference pictures (``is_reference`` low) are
taken and dropped. Macroblock (x, y) of a field picture goes to row
``2y + p`` of the frame, where ``p`` is 1 for a bottom field, so the two
fields of a frame fill one motion store. Frame pictures of interlaced
streams keep the frame rows.

When ``col_valid`` is set in ``cmd_pic_cfg``, hv_nbr reads the motion
store of DPB buffer ``col_dpb``, at
``cmd_fence_cfg.dpb_base[col_dpb] + target.motion - target.luma``. It
reads bytes 0 to 159 of each entry (ten beats, or eight and two at a 4 KB
boundary) for the ``pic_mbs`` macroblocks of the current picture in
decoding order, with the same addressing as the writes, and delivers one
``mot_store_t`` per macroblock on ``nbr_mvp_col`` with bytes 160 to 255
zero. Besides the record being assembled and the one at the output, up
to four entries are held in a buffer, and a read is issued only for an
entry that has a free place there. An error response is reported by
hv_mif on ``mif_cmd_rd_error`` and the data is delivered as returned.
hv_mvp takes one co-located record for every macroblock of a picture
with ``col_valid`` set, whatever its slice type, and drops the records
of P, I and skipped P macroblocks. hv_cmd sets ``col_valid`` and
``col_dpb`` from the descriptor word D_COLOC, which software leaves zero
in pictures without B slices. Records that hv_mvp has not taken are dropped at the next
``cmd_pic_start`` or ``cmd_eng_clear``, and ``nbr_cmd_idle`` does not
wait for them.

In a stream opened with S_CFG.INTERLACED (``interlaced`` in
``cmd_pic_cfg``), every picture other than an MBAFF frame reads both
entries of the frame macroblock pair that holds its macroblock, the upper
one first. For macroblock (x, y) these are rows ``2y`` and ``2y + 1`` in a
field picture and rows ``2(y/2)`` and ``2(y/2) + 1`` (integer division)
in a frame picture, so a frame picture reads each pair row twice. Each
macroblock then costs 20 beats of co-located reads, and the buffer of
four entries holds two macroblocks.

One record per macroblock is built from the two entries by the structure
of the current picture and byte 136 [1] and [2] of the deciding entry. In
a frame picture the deciding entry is the upper one. In a field picture
it is the entry of the parity of RefPicList1[0], which hv_cmd passes as
``col_bottom`` from D_COLOC[5], so the lower entry is used when
``col_bottom`` is set.

=============== =================== ================================================
Current picture Deciding entry      Record
=============== =================== ================================================
field           of a field picture  the deciding entry
field           field macroblock of the entry of the current parity (clause
                a frame             8.4.1.2.1), the lower one for a bottom field
field           frame macroblock    quadrants 0 and 1 of the upper entry and 2 and 3
                                    of the lower entry, byte 136 [1] clear
frame           frame macroblock    the lower entry for odd y, else the upper
frame           field macroblock    quadrants ``2(y mod 2)`` and ``2(y mod 2) + 1``
                                    of the upper entry as quadrants 0 and 1 and
                                    those of the lower entry as 2 and 3, byte 136
                                    [1] set
=============== =================== ================================================

The deciding entry is always one that the co-located picture wrote. A
field decoded as a field picture writes only the rows of its own parity,
and the rows of the other parity can hold the other field of the frame,
an older picture of the same DPB buffer or memory that was never
written, so nothing from them enters the record. A frame, an MBAFF frame
and a complementary reference field pair write both entries of every
pair, so a field picture over a field pair of an MBAFF frame can take
the entry of its own parity.

A quadrant moves with its four vectors of each list, its reference bytes
and its reference indices. A combined record has byte 136 [0] set only
when both entries are intra, has byte 136 [2] clear, and is zero in
bytes 137 to 139 and 148 to 255. An intra entry holds 255 in every
reference index, so its quadrants count as unused.

hv_nbr takes ``width_mbs``, ``height_mbs``, ``pic_mbs``, ``structure``,
``standard``, ``interlaced``, ``is_reference``, ``col_valid``,
``col_dpb``, ``col_bottom`` and the
``target`` addresses from ``cmd_pic_cfg``, and ``dpb_base`` from
``cmd_fence_cfg``, at ``cmd_pic_start``. Its ports beyond those of the
first three classes are:

================================ ====== =============================================
Port                             Dir.   Content
================================ ====== =============================================
``cmd_fence_cfg``                in     ``fence_cfg_t`` from hv_cmd
``mvp_nbr_mot_wr``               in     ``nbr_mot_t`` with ``_valid`` and ``_ready``
``nbr_mvp_mot_up``               out    ``nbr_mot_up_t`` with ``_valid`` and
                                        ``_ready``
``mvp_nbr_store``                in     ``mot_store_t`` with ``_valid`` and ``_ready``
``nbr_mvp_col``                  out    ``mot_store_t`` with ``_valid`` and ``_ready``
``nbr_mif_col_rd_req``           out    read client ``RD_COL`` (ARID 3), with
                                        ``mif_nbr_col_rd_rsp``
``nbr_mif_mot_wr_req``           out    write client ``WR_MOT`` (AWID 1), with
                                        ``nbr_mif_mot_wr_data`` and
                                        ``mif_nbr_mot_wr_rsp_valid``
================================ ====== =============================================

The client ports follow the names of the row scratch clients with
``col_`` and ``mot_`` inserted (``nbr_mif_col_rd_req_valid``,
``mif_nbr_mot_wr_data_ready``) and connect to entries ``RD_COL`` and
``WR_MOT`` of hv_mif's client arrays.

Inter prediction
----------------

hv_mvp turns each inter macroblock into prediction commands for
hv_interp and fetch commands for hv_mcf, and sends one motion record per
macroblock to hv_ipred. Every link is a valid/ready handshake.

=============== ================= ==================================================
Link            Record            Content
=============== ================= ==================================================
mvp to mcf      ``fetch_cmd_t``   reference rectangle of one list and plane
mcf to interp   ``ref_row_t``     one row of reference samples
mvp to interp   ``pred_cmd_t``    one partition, its phases and weights
interp to ipred ``pix_blk_t``     predicted 4x4 blocks of an inter macroblock
mvp to ipred    ``mb_motion_t``   vectors and reference pictures for the loop filter
=============== ================= ==================================================

A prediction command covers one partition or sub-partition (or several
that share their vectors and references, merged by hv_mvp). For every
command, in command order, hv_mvp issues its fetch commands in the order
list 0 luma, list 0 chroma, list 1 luma, list 1 chroma, leaving out an
unused list. hv_mcf returns the rows of each fetch command in order, top
row first, and marks the last row of each command with ``last``.

A fetch command names the DPB buffer, the plane and the integer position
of the rectangle's top-left sample in that plane (luma samples, or
chroma sample pairs for the chroma plane), with its width and height in
the same units. The rectangle includes the filter margin: for a luma
block of width w with a fractional horizontal phase it starts two
samples left of the integer position and is w + 5 wide, otherwise w wide,
and likewise vertically. A chroma rectangle is one pair wider and one row
higher than the block when the phase in that direction is not zero. The
margin of each rectangle follows the vector of the fetch's list, so the
list 0 and list 1 rectangles of one command can differ in size. The
position may lie anywhere, far outside the picture included. hv_mcf
clamps every row and column to the picture (``pic_cfg_t`` width and
height in macroblocks), so samples outside it repeat the edge. ``field``
and ``bottom_field`` select field lines of the reference. They are zero
in H.264 frame pictures outside MBAFF field macroblocks, and MPEG-2 frame
pictures set them for field and dual-prime predictions.

A row holds the rectangle's samples from sample 0, left-aligned, and
zeros after the width. Chroma rows hold Cb and Cr interleaved (Cb of
pair i in sample 2i, Cr in sample 2i+1). A rectangle whose rows hold at
most 13 samples (``REF_PAIR_SAMPLES``, so luma width 13 or less and
chroma width 6 pairs or less) sends two rows per transfer, the upper
one in ``pix`` and the next one in ``pix_below``. The last row of an odd
height then travels alone, with ``pix_below`` zero. Wider rectangles
send one row per transfer with ``pix_below`` zero. ``last`` marks the
transfer that holds the rectangle's last row, and ``error`` is set on a
transfer when either row contains data from a read that returned an AXI
error.

``pred_cmd_t`` gives the partition's position in 4x4 units, its size in
luma samples, the lists used, a set of phases per list and the weights.
The phase fields are indexed by list (``frac_x[0]`` for list 0,
``frac_x[1]`` for list 1), because the two vectors of a bi-predicted
partition need not share their fractional parts.

========================= ====== ==============================================
Field                     Bits   Content
========================= ====== ==============================================
``frac_x[list]``          2      horizontal luma phase, quarter samples
``frac_y[list]``          2      vertical luma phase, quarter samples
``chroma_frac_x[list]``   3      horizontal chroma phase, eighth samples
``chroma_frac_y[list]``   3      vertical chroma phase, eighth samples
``mode``                  2      ``PRED_H264``, ``PRED_MPEG`` or ``PRED_DUAL_PRIME``
``rounding_control``      1      MPEG-4 rounding_control, zero in other commands
``field_rows``            1      the rows are field rows of an MPEG-2 frame picture
``bottom_rows``           1      with ``field_rows``, the rows of the bottom field
========================= ====== ==============================================

With ``field_rows`` set, row ``k`` of the command is placed on macroblock
row ``2k + bottom_rows``, and chroma row ``k`` on chroma row
``2k + bottom_rows``. Such a command is 16 wide and 8 rows high with
``blk_y`` 0. hv_mvp_m2 sets it for the field and dual-prime predictions
of MPEG-2 frame pictures, and every other command has both fields clear.
The command must be 16 wide because the two rows of a paired transfer
would land on adjacent macroblock rows, and the bound checker asserts
the width, ``blk_x`` 0 and an MPEG mode.

For 4:2:0 the luma phase is bits 1:0 of the vector component and the
chroma phase is bits 2:0, so the low two bits of a chroma phase equal
the luma phase of the same list. The phases of an unused list are zero.
hv_interp filters the rows of each list with the phases of that list.

With ``weighted`` low the prediction is the default one (a single list,
or the rounded average of both). With ``weighted`` high hv_interp
applies the explicit formula of the standard with the log2 denominators
and the weights and offsets of the command, for one list or both. hv_mvp
gives implicit weights in the same form (denominator 5, offsets zero).
Offsets are already scaled for 8-bit samples.

hv_interp sends the 24 predicted blocks of every inter macroblock (skipped
ones included) in block order 0 to 23, with the same block numbering as
the reconstructed blocks, after the last command of the macroblock
(``last_in_mb``). Intra macroblocks have no commands and no predicted blocks. A concealed
macroblock of a picture with ``conceal_ref_valid`` is predicted like a
P_Skip macroblock with a zero vector from ``conceal_ref_dpb``: hv_mvp
issues one 16x16 list 0 command with default weighting, and hv_interp
sends its 24 blocks. Other concealed macroblocks have no commands. hv_ipred pairs the predicted blocks with the residual
blocks of the same index.

The commands of a macroblock must cover all 16 of its 4x4 luma blocks,
because a block that no command writes is sent with stale samples.
hv_interp counts the rows of every fetch from its command and the phases
of the fetch's list (h rows, or h + 5 with a vertical luma phase, and
h/2 or h/2 + 1 with a vertical chroma phase), and halves the count,
rounding up, for partitions 8 or less wide. ``last`` must be set on
exactly that transfer. ``error`` is not read by hv_interp, which predicts
from the samples as delivered. In monochrome pictures (``CHROMA_MONO``
in ``pic_cfg_t``, sampled at ``cmd_pic_start``) hv_mvp issues no chroma
fetches, and hv_interp sends blocks 16 to 23 with every sample at 128.

hv_interp takes one transfer per cycle. A row passes the horizontal
six-tap filter, a window of the five transfers before it with the
vertical six-tap filter, the selection of the quarter-sample position and
the weighting stage, and is written into the macroblock buffer eleven
register stages after it was accepted. The phases of the row's list
travel with the row in its tag, and no stage after the sequencer reads
the command. Each filter is built as pair sums of symmetric taps
followed by ``outer + 5 * (4 * inner - mid)``, one pipeline stage each.
The half-sample position j is filtered vertically from the unrounded
horizontal sums, and chroma rows use the same stages for their two
bilinear products. The list 0 rows of a bi-predicted command wait in a
24-row store until the list 1 rows with the same index reach the
weighting stage. Default prediction is handled as explicit weighting
with unit weights, so one datapath of multiply, round, shift, offset and
clip serves every mode.

The datapath has 16 lanes. A 16-wide partition fills them with one row.
For a partition 8 or less wide, the lower eight lanes filter the upper
row of a transfer and the upper eight lanes the row below it. Each
paired transfer then yields output rows 2m and 2m + 1 side by side, and
each half picks its six vertical taps from the current transfer and the
three before it. The vertical luma margin therefore costs three
transfers instead of five, and the chroma margin one. Paired chroma
results are arranged as Cb of both rows in lanes 0 to 7 and Cr in lanes
8 to 15, so the weights of a lane follow its component in both modes.

The macroblock buffer holds two macroblocks in eight RAMs of 48 rows of
two samples. Each row is rotated across the RAMs by a skew of its row
number within the 4x4 block row: 0, 4, 2 and 6 RAMs for luma rows and
0, 2, 4 and 6 for chroma rows. The two rows of a paired write and all
four rows of a 4x4 block therefore touch different RAMs, and a block is
read in one cycle. Rows of the next macroblock are accepted while the
previous one drains. Rows of a third macroblock wait until the first has
been sent. hv_interp holds one command beyond the one in progress, and
``interp_cmd_idle`` is high when it holds no command, no row in flight
and no undelivered block. ``cmd_eng_clear`` drops every command, row and
block.

The figures below are measured by ``make unit_interp`` with no stalls on
any port and every phase fractional, so every fetch carries its full
margin. Single-list macroblocks use list 0.

====================== ================ ============== =====================
Macroblock             Transfers        First          Each further one
====================== ================ ============== =====================
bi-predicted 16x16     60               109 cycles     60 cycles
bi-predicted 4 x 8x8   80               129 cycles     80 cycles
bi-predicted 16 x 4x4  224              273 cycles     224 cycles
single-list 16x16      30               79 cycles      38.1 cycles
single-list 4 x 8x8    40               89 cycles      43.0 cycles
single-list 16 x 4x4   112              161 cycles     112 cycles
====================== ================ ============== =====================

Every command follows the previous one without an idle cycle. A
single-list 16x16 or 4 x 8x8 macroblock still waits a few cycles for its
bank, which is freed only when the macroblock two before it has been
sent.

An 8x8 partition with both phases fractional takes 7 transfers for its
13 luma rows and averages 9.1 predicted luma samples per cycle over its
luma pass. A 16-wide partition takes 21 transfers and averages 12.2.
hv_mcf delivers the 13 rows of such an 8x8 rectangle in 7 cycles
(see the reference cache), so the pair of units sustains at least 8
predicted luma samples per cycle for partitions 8 or more wide.

MPEG half samples
~~~~~~~~~~~~~~~~~

A command with ``mode`` ``PRED_MPEG`` or ``PRED_DUAL_PRIME`` is predicted
with the bilinear half-sample filter of MPEG-2 and MPEG-4 Part 2. Its luma
phases must be 0 or 2 and its chroma phases 0 or 4, so a half-sample
vector component ``v`` gives a luma phase of ``2 * (v & 1)``. The fetch
rectangles follow the margin rule above unchanged (two samples and two
rows before the integer position and w + 5 by h + 5 with a luma half
phase, one pair and one row more with a chroma half phase), so an MPEG
command takes the transfers and cycles of an H.264 command with the same
phases. With ``A`` the integer sample, ``B`` its right, ``C`` its lower
and ``D`` its lower right neighbour, and ``r`` the command's
``rounding_control``, each list is predicted as follows, for luma and for
Cb and Cr alike.

========================== =================================
Position                   Prediction
========================== =================================
integer                    ``A``
horizontal half            ``(A + B + 1 - r) >> 1``
vertical half              ``(A + C + 1 - r) >> 1``
both half                  ``(A + B + C + D + 2 - r) >> 2``
========================== =================================

A command with both lists gives ``(p0 + p1 + 1) >> 1``, which is the
bidirectional average of MPEG-2 and the average of the two field
predictions of dual prime. A ``PRED_DUAL_PRIME`` command must use both
lists, the same-parity prediction in list 0 and the opposite-parity one
in list 1, and is otherwise predicted as ``PRED_MPEG``. ``weighted``, the
weights and the offsets are ignored in both MPEG modes, and
``rounding_control`` must be zero for MPEG-2 and for ``PRED_H264``.

Luma takes ``A`` to ``D`` from the six-tap window beside the vertical
filter, adds them as four terms with the one-dimensional and integer
positions repeating their samples (``2A + 2B``, ``4A``), adds ``2 - r``
and shifts by 2, which equals the table. The result takes the place of
the half sample b in the selection stage. Chroma runs through the
eighth-sample bilinear path, which gives the table exactly at phases 0
and 4 with its rounding term of 32. ``rounding_control`` lowers that term
to 16 at the two-dimensional position and to 0 at the one-dimensional
ones. The bound checker asserts the phases, the two lists of dual prime
and a zero ``rounding_control`` in H.264 commands.

``make unit_interp`` runs MPEG pictures after every H.264 case of each
seed, so the H.264 stimulus and figures are those above. Their expected
samples are computed in the testbench from the table, independently of
the reference model, for 16x16, 16x8 and 8x8 partitions and random other
shapes, one list or two, dual prime, both values of
``rounding_control``, every phase of luma and chroma, and random
``weighted`` flags and weights.

Among these macroblocks, about three in ten are the field or dual-prime
predictions of an MPEG-2 frame picture, two 16x8 commands with
``field_rows``, the top field first or, in a quarter of them, the bottom
field first. Their expected samples come from the reference model's
prediction path (``pred_chroma_rect`` of ``hv_inter_pred``, which the
MPEG-2 model uses for luma and chroma, and its default average), placed
on the rows of each field as the model places them. The run fails
unless both parities with one list, two lists and dual prime, every luma
and chroma phase, the bottom-first order and a monochrome picture have
occurred.

Inter syntax in the parse stage
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

hv_vld parses the CAVLC macroblock layer of P and B slices in frame
pictures and fills ``mb_inter_syn_t`` as described under vector
prediction. Every syntax element takes one cycle, and each mvd component
counts as one element. ref_idx coded as a single bit (two active entries
in its list) are the exception: the pending ones of a list are taken
together in one cycle, and those of list 1 join them when list 1 is coded
the same way. The elements are read from the precomputed Exp-Golomb
fields of the bitstream view, and the length consumed for an element is
selected by registers only. A B_8x8 macroblock with four B_Bi_4x4
sub-macroblocks and two active references per list spends 74 cycles
before its residual. The partitions and lists of mb_type and sub_mb_type
come from the package ``hv_mb_type_pkg``, which hv_cabac shares.

A non-zero mb_skip_run emits that many records of kind MB_P_SKIP or
MB_B_SKIP at one per macroblock. A skipped record has a CBP of zero, no
coefficient blocks, the running QPY and ``partition`` 3. The slice ends
after a skipped run only when the run is complete and no slice data is
left.

The mvd of a partition is written to every 4x4 block that it covers.
``ref_idx`` is coded as te(v) against the active count of its list, as a
single inverted bit when the count is two, and is absent when the count
is one. For the inter macroblocks of a P or B slice the coded block
pattern uses the inter column of the me(v) mapping, and
transform_size_8x8_flag is read when the luma pattern is non-zero,
``transform_8x8_mode`` is set and no sub-macroblock is smaller than 8x8.
A direct block counts as smaller than 8x8 unless ``direct_8x8_inference``
is set, which also applies to B_Direct_16x16. The residual is parsed as
for intra macroblocks, and nC of a skipped neighbour is 0.

hv_vld snoops the flag word of every list entry on the reference-table
write bus (``cmd_vld_ref_wr``, words 0 to 127) and keeps one valid bit
per slot, list and index. The table of a slot must therefore be written
before its slice entry reaches hv_vld. The following are syntax errors of
the macroblock and are handled as intra syntax errors are:

* mb_type above 30 in a P slice or above 48 in a B slice, and sub_mb_type
  above 3 or 12.
* mb_skip_run beyond the last macroblock of the picture.
* A ref_idx at or above the active count of its list.
* A reference index, coded or inferred as 0, whose entry is not valid.
* An mvd component outside [-32768, 32767].

Because the view rejects Exp-Golomb codes with 16 or more leading zeros,
a CAVLC mvd lies within [-32767, 32767] and the last check cannot fire
there.

=========================== ====== ===============================================
Port                        Dir.   Content
=========================== ====== ===============================================
``cfg_vld_inter_enable``    in     parse P and B slices, otherwise they are
                                   concealed as before (defaults to 0)
``cmd_vld_ref_wr_valid``    in     reference-table write strobe (defaults to 0)
``cmd_vld_ref_wr``          in     ``ref_tbl_wr_t`` word of a slot's table
=========================== ====== ===============================================

The top ties ``cfg_vld_inter_enable`` high and connects the table ports
to hv_cmd's reference-table write bus. With ``cfg_vld_inter_enable`` low,
a P or B slice entry is concealed and the picture is reported as before. With
``constrained_intra_pred`` set, an inter neighbour counts as missing when
Intra4x4PredMode or Intra8x8PredMode is predicted, but the check of a
coded intra mode against its reference samples still treats it as
present.

Vector prediction
~~~~~~~~~~~~~~~~~

hv_mvp has two stages joined by a one-macroblock register, so the
vectors of one macroblock are derived while the commands of the previous
one go out. The derivation stage takes a macroblock record together with
its motion bundle and, in B slices, its co-located record, and walks the
partitions in decoding order. Each partition passes four steps for both
lists at once: neighbour selection, the reference comparisons of clause
8.4.1.3, the median, and the addition of the mvd, which writes the
vectors, reference indices and a done flag per 4x4 block. A neighbour
inside the macroblock is available once its block is done. The left
neighbour is the previous macroblock's right column, kept in hv_mvp, and
the neighbours above come from the bundle. A neighbour is unavailable
outside the picture, in another slice, and when its kind is
``MB_CONCEAL``. An intra neighbour is available with no reference.

At the top, every macroblock record of hv_vld goes to both hv_itq and
hv_mvp. Each receiver sees ``valid`` until it has taken the record, and
hv_vld moves on once both have. A register per receiver remembers that
it has taken the record, and ``cmd_eng_clear`` resets both.

The command stage merges blocks with equal references and vectors into
one 16x16 command when the whole macroblock agrees, else into one 8x8
command per agreeing 8x8 block, else into 4x4 commands, and issues them
in ``luma4x4BlkIdx`` order. For each command it reads the two reference
entries and weights from the slot's table, and then issues the
prediction command and its fetch commands in the order given above. The
motion record, the motion store record and the upper-row record leave
after the last command.

=========================== ====== ==================================================
Port                        Dir.   Content
=========================== ====== ==================================================
``cmd_mvp_poc``             in     PicOrderCnt of the picture (D_POC), taken at
                                   ``cmd_pic_start``
``cmd_mvp_slice``           in     ``slice_cmd_t`` with ``_valid``, slice type and
                                   direct mode of a slot
``cmd_mvp_ref_wr``          in     ``ref_tbl_wr_t`` with ``_valid``, one word of a
                                   slot's reference table
``vld_mvp_mb``              in     ``mb_syn_t`` with ``_valid`` and ``_ready``
``nbr_mvp_mot_up``          in     ``nbr_mot_up_t`` with ``_valid`` and ``_ready``
``nbr_mvp_col``             in     ``mot_store_t`` with ``_valid`` and ``_ready``
``mvp_nbr_mot_wr``          out    ``nbr_mot_t`` with ``_valid`` and ``_ready``
``mvp_nbr_store``           out    ``mot_store_t`` with ``_valid`` and ``_ready``
``mvp_ipred_motion``        out    ``mb_motion_t`` with ``_valid`` and ``_ready``
``mvp_interp_cmd``          out    ``pred_cmd_t`` with ``_valid`` and ``_ready``
``mvp_mcf_fetch``           out    ``fetch_cmd_t`` with ``_valid`` and ``_ready``
``mvp_cmd_error``           out    pulse with the records of a macroblock whose
                                   vector does not fit ``mb_motion_t``
``mvp_cmd_idle``            out    no macroblock, command or record held
=========================== ====== ==================================================

hv_mvp reads the picture's chroma format, ``weighted_pred``,
``weighted_bipred_idc``, ``direct_8x8_inference``, ``conceal_ref_valid``,
``conceal_ref_dpb``, ``col_valid`` and ``field_poc_delta`` from
``cmd_pic_cfg`` at ``cmd_pic_start``. It takes a macroblock record and
its bundle in the same cycle. While ``col_valid`` is set there is one
co-located record for every macroblock record, and outside MBAFF frames
it is taken in the same cycle as the macroblock. P, I, concealed and
skipped P macroblocks drop it, so a picture can mix P and B slices.

The parse stage fills ``mb_inter_syn_t`` as follows:

* ``partition`` is 0 for 16x16, 1 for 16x8, 2 for 8x16 and 3 for 8x8,
  B_Direct_16x16 and the skipped kinds.
* For 8x8 partitions ``sub_type`` holds sub_mb_type as coded, in the P
  numbering in P slices and the B numbering in B slices, so
  B_Direct_16x16 is partition 3 with every sub type 0. For the other
  partitions ``sub_type[i]`` gives the lists of partition i as the B
  sub types do (1 list 0, 2 list 1, 3 both), and P macroblocks leave it
  zero.
* ``ref_idx`` holds the index in use per 8x8 block, 0 for P_8x8ref0 and
  for a list with one active entry. Unused lists and direct blocks are
  ignored.
* ``mvd`` is read at the first 4x4 block of each partition.

The reference table of a slot is written in ascending word order, before
the first macroblock of its slice reaches hv_mvp and only after every
macroblock of the slot's previous slice has left it. hv_mvp keeps words
0 to 127 (the lists), 128 to 383 (the weights, of which it keeps 9 bits
of each weight and 8 bits of each offset), word 384 (the denominators)
and words 400 to 415 (the co-located map), and ignores the others. Each
entry is stored when its POC word arrives and each weight set when its
Cr word arrives.

Spatial direct prediction derives the reference indices and vectors of
the whole macroblock once, from the neighbours of a 16x16 partition,
before the first direct 8x8 block. colZeroFlag needs RefPicList1[0] to be
short-term and the co-located block to use reference index 0, which the
co-located record holds in bytes 140 to 147 of the motion store layout.
Temporal direct prediction maps the co-located reference through the
co-located map (index 0 when the map holds 255) and scales the vector
with DistScaleFactor, unscaled for a long-term list 0 reference or a
zero POC distance. It is evaluated once per 8x8 block with
``direct_8x8_inference``, at the corner block, and once per 4x4 block
without it. DistScaleFactor and the implicit weights use the same
four-stage unit: POC distances, clipping and the reciprocal
``(16384 + |td / 2|) / td`` from a 255-entry constant table
(``hv_mvp_recip``, written by ``gen_hv_mvp_recip.py``), the product with
tb, and rounding and clipping.

A prediction command carries the luma and chroma phases of each list
it uses, and the phases of an unused list are zero. Weights and offsets
of an unused list are zero, and with default weighting every weight,
offset and denominator is zero.

A concealed macroblock of a picture with ``conceal_ref_valid`` gives one
16x16 list 0 command with zero vector and default weighting from
``conceal_ref_dpb``. Intra, I_PCM, ``MB_INTRA_DCT`` and other concealed
macroblocks give no command, and so does every concealed MCU of a JPEG
picture, whatever ``conceal_ref_valid`` holds. All of them give a motion
record with no valid block, a motion store record marked intra, and an
upper-row record with no used block.

Vectors are kept as 16-bit values and wrap like the standard's
arithmetic. ``mb_motion_t`` holds 14 bits per component, so a macroblock
with a component outside [-8192, 8191] raises ``mvp_cmd_error`` with its
records. The vector is still used as computed, and hv_mcf clamps the
position. Invalid reference-table entries never reach hv_mvp, because
the parse stage treats them as syntax errors.

hv_mvp also reads ``structure`` from ``cmd_pic_cfg``. Every macroblock
of a field picture (``PIC_TOP`` or ``PIC_BOTTOM``) is a field macroblock
of the same field, so the neighbour rules of frame pictures apply, and
vertical vectors are in field rows. A reference index of a field slice
names a field, the DPB index and bottom bit of its table entry. Every
fetch command of a field picture has ``field`` set and ``bottom_field``
from that entry, with rows in field coordinates, and hv_mcf clamps it to
the height of the field. A copy-concealed macroblock reads the field of
its own parity. Temporal scaling and implicit weights take the POC words
of the table and ``cmd_mvp_poc`` as they are, which in a field slice are
field order counts.

When a field refers to a field of the other parity, the vertical chroma
vector is moved by -2 in a top field and by +2 in a bottom field (in
eighths of a chroma sample), as clause 8.4.1.4 specifies. The moved
vector gives both the chroma phase of the prediction command and the
chroma rectangle of the fetch.

The motion store record of a field picture has byte 136 [1] and [2] set, and its
reference bytes carry the bottom bit of each field. hv_dbf compares
references by ``ref_pic`` of ``mb_motion_t`` alone, which in a field
picture must name a field. ``ref_pic`` (``ref_pic_t``) holds the whole
DPB index in ``dpb`` and the bottom bit of the field in ``bottom``, so the
two fields of a frame differ and every buffer has its own value. Frame
pictures send the DPB index with ``bottom`` clear.

The co-located record comes from hv_nbr as described under Motion store
and co-located motion, and its byte 136 [1] tells how the structures
meet. Interlaced streams have ``direct_8x8_inference``, and the block
used for 8x8 block (x8, y8) of the current macroblock (x, y) is then:

==================== ================ =============================== =========== ==========
Current picture      Co-located       Block of the record             Vertical    Map byte
                                                                      vector
==================== ================ =============================== =========== ==========
frame                frame            corner block of the 8x8 block   as stored   ``2k``
field                field            corner block of the 8x8 block   as stored   ``2k + b``
field                frame            (12 x8, 8 y8)                   halved      ``2k + p``
frame                field            (12 x8, 4 y8) of half ``f``     doubled     ``2k``
==================== ================ =============================== =========== ==========

Positions are in luma samples. ``k`` is the DPB index of the co-located
reference, ``b`` its bottom bit and ``p`` the parity of the current
field. Halving rounds toward zero. The half ``f`` of a frame picture over
a field pair is the field of RefPicList1[0] whose order count is nearer
to ``cmd_mvp_poc``, the bottom field when both are equally near. The two
order counts follow from the POC word of its table entry and the
difference in bytes 1 to 3, and hv_mvp compares them for every slot in
four register stages after the entry is written. Spatial direct takes
colZeroFlag from the same block and reference index, with the vector as
stored.

The figures below are measured by ``make unit_mvp_perf`` with no stalls.
In the bi-predicted cases every vector is fractional, so no blocks merge.
The temporal case is B_Skip without ``direct_8x8_inference`` and with an
intra co-located macroblock, so it is limited by derivation. Derivation
takes 5 cycles per partition, 3 per spatial direct 8x8 block and 12 per
temporal direct evaluation. The command stage takes 3 cycles per command
and one per fetch, and 5 more for implicit weights.

====================== ========== ==================== ===================
Macroblock             Weighting  First macroblock     Each further one
====================== ========== ==================== ===================
bi-predicted 16x16     default    17 cycles            9 cycles
bi-predicted 4 x 8x8   default    53 cycles            30 cycles
bi-predicted 16 x 4x4  default    197 cycles           114 cycles
bi-predicted 16x16     implicit   22 cycles            14 cycles
bi-predicted 4 x 8x8   implicit   73 cycles            50 cycles
bi-predicted 16 x 4x4  implicit   277 cycles           194 cycles
B_Skip temporal 4x4    default    204 cycles           194 cycles
====================== ========== ==================== ===================

MBAFF frames
~~~~~~~~~~~~

In an MBAFF frame (``structure`` ``PIC_MBAFF``) the record's ``field``
bit is mb_field_decoding_flag of the pair and ``bottom`` marks the bottom
macroblock, whose ``mb_y`` is odd. Both macroblocks of a pair receive the
same motion bundle, in which the plain records are the bottom and the
``_top`` records the top macroblocks of the pairs above. hv_mvp keeps the
right columns of both macroblocks of the left pair and the bottom row and
right column of the current pair's top macroblock. The neighbours of
clause 6.4.12.2 are then taken as follows, where yN is the luma row of the
neighbouring sample relative to the current macroblock:

================ =========== ===================================== =========================================
Current          Neighbour   Frame pair as neighbour               Field pair as neighbour
================ =========== ===================================== =========================================
frame, top       A           left top, row yN                      left top for even yN, else left bottom,
                                                                   row yN/2
frame, bottom    A           left bottom, row yN                   as above, row 8 + yN/2
field            A           left top for yN below 8, else left    left macroblock of the same parity,
                             bottom, row 2 yN mod 16 (plus 1 in    row yN
                             a bottom macroblock)
frame, top       B, C, D     bottom macroblock of the pair above   bottom macroblock of the pair above
frame, bottom    B           top macroblock of the current pair    top macroblock of the current pair
frame, bottom    C           not available                         not available
frame, bottom    D           left top, row 15                      left bottom, row 7
field, top       B, C, D     bottom macroblock of the pair above   top macroblock of the pair above
field, bottom    B, C, D     bottom macroblock of the pair above   bottom macroblock of the pair above
================ =========== ===================================== =========================================

B, C and D take the pair above, above right and above left. The D
neighbour of a partition below the top row is the A case with yN one row
above the partition. A pair is available when its top macroblock is in
the same slice and not concealed. A field neighbour of a
frame macroblock gives twice its vertical vector and half its reference
index, and a frame neighbour of a field macroblock half its vertical
vector (rounded toward zero) and twice its reference index. The scaled
values enter the reference comparisons, the median, the P_Skip zero test
and the reference choice of spatial direct.

A field macroblock refers to fields. Reference index i names table entry
i/2, the field of the macroblock's own parity for even i and the other
field for odd i. Its fetch commands have ``field`` set, ``bottom_field``
from that parity and rows in field coordinates starting at 16 times the
pair row, and its chroma vector moves by 2 between fields of opposite
parity as in field pictures. Explicit weights come from entry i/2.
Implicit weights and temporal scaling use the order counts of the fields
concerned, which follow from the POC word and bytes 1 to 3 of the table
entry, and for the current picture from ``cmd_mvp_poc`` and
``field_poc_delta``. Frame macroblocks behave as in frame pictures. The
motion records of field macroblocks name fields as in field pictures, and
their motion store records have byte 136 [1] set and [2] clear, reference bytes with
the bottom bit of each field and reference indices and vertical vectors in
field units. A copy-concealed macroblock is copied as a frame macroblock.

hv_nbr hands an MBAFF frame the motion store entry at each macroblock's
own position. The top macroblock of a pair takes its own record ahead,
then the bottom macroblock's record together with itself, and the bottom
macroblock takes none. From the two entries hv_mvp forms the record of
the current macroblock's structure: the entry of its own row when the
co-located pair has the same structure, quadrants 0 and 1 of the upper and
2 and 3 of the lower entry for a field macroblock over a frame pair, and
the quadrants of its own row of both entries for a frame macroblock over
a field pair. The block table of co-located motion then applies with the
field macroblock in the rows of field pictures and the frame macroblock in
the rows of frame pictures. The map byte of a field macroblock is
``2k``, and its list 0 index is twice that byte, plus one when the
co-located macroblock is a field macroblock whose reference has the other
parity. RefPicList1[0] of
a field macroblock is the field of its own parity.

MPEG-2 vectors
~~~~~~~~~~~~~~

``hv_mvp_m2`` decodes the vectors of MPEG-2 macroblocks from the records
described under MPEG-2 macroblocks and issues their prediction and fetch
commands. hv_mvp instantiates it in the full build. It has two stages
joined by a one-macroblock register. The derivation stage takes a
record, decodes every component of ``vector[r][s][t]`` in the next cycle
and plans the commands of the macroblock in the cycle after. The command stage issues each prediction
command followed by its fetch commands in the order of H.264 (list 0
luma, list 0 chroma, list 1 luma, list 1 chroma) and pushes the motion
record, which is zero, after the last fetch. It drives the queues of
hv_mvp through push and space signals, as hv_mvp_cmd does.

======================= ====== ===============================================
Port                    Dir.   Content
======================= ====== ===============================================
``pic_start``           in     takes ``structure``, ``target_dpb``,
                               ``conceal_ref_valid``, ``conceal_ref_dpb`` and
                               ``mpeg2`` from ``pic_cfg``
``mb``                  in     ``mb_syn_t`` with ``mb_valid`` and ``mb_ready``
``pred``                out    ``pred_cmd_t`` with ``pred_push`` and
                               ``pred_space``
``fetch``               out    ``fetch_cmd_t`` with ``fetch_push`` and
                               ``fetch_space``
``rec_push``            out    motion record of the macroblock, with
                               ``rec_space``
``busy``                out    a record, a plan or a command is held
======================= ====== ===============================================

A component is predicted by PMV[r][s][t], halved by an arithmetic shift
for the vertical component of a field or dual-prime vector in a frame
picture. The coded difference is added, and the sum is brought into
[-16f, 16f - 1] with ``f = 1 << (f_code[s][t] - 1)`` by one addition or
subtraction of 32f. PMV[r][s][t] takes the vector, doubled where the
prediction was halved, and with one vector per direction PMV[1][s] takes
the value of PMV[0][s]. The predictors are zero for the first macroblock
of a slice and are cleared after an intra macroblock without
concealment vectors, after a skipped P macroblock or a P macroblock
without forward motion, and after a concealed macroblock. An intra
macroblock with concealment vectors (``sub_type[0][2]``) decodes one
forward vector in the format of the picture and gives no command.

Each macroblock is predicted as follows. A skipped B macroblock takes
the directions of the macroblock before it and PMV[0][s] as its
vectors, and a skipped P macroblock and a P macroblock without forward
motion take a zero forward vector. Neither reads the record's direction
flags.

=============================== ================================= =============================================
Macroblock                      Commands                          Lists
=============================== ================================= =============================================
frame picture, frame prediction one 16x16                         frame lines of ``forward_dpb`` and
or no coded vector                                                ``backward_dpb``
frame picture, field prediction two 16x8 with ``field_rows``, the field ``motion_vertical_field_select[r][s]``
                                top lines then the bottom lines   with ``vector[r][s]``
frame picture, dual prime       two ``PRED_DUAL_PRIME`` 16x8 with list 0 the field of the lines' parity with
                                ``field_rows``                    ``vector[0][0]``, list 1 the other field with
                                                                  the derived vector
field picture, field prediction one 16x16                         the selected field, the own parity without a
or no coded vector                                                coded vector
field picture, 16x8             two 16x8 (``blk_y`` 0 and 2), one ``vector[r][s]`` on its selected field
                                16x16 when both halves agree
field picture, dual prime       one ``PRED_DUAL_PRIME`` 16x16     list 0 the own parity with ``vector[0][0]``,
                                                                  list 1 the other parity with the derived vector
concealed                       one 16x16, zero vector            list 0 from ``conceal_ref_dpb`` when
                                                                  ``conceal_ref_valid`` is set, the own parity
                                                                  in a field picture
=============================== ================================= =============================================

The two halves of a 16x8 prediction agree when every used list has the
same vector and field select in both. Concealed macroblocks without a
concealment reference and intra macroblocks give only the motion
record.

The opposite-parity vector of dual prime is
``((v * m + (v > 0)) >> 1) + dmvector[t]``, plus ``e`` for the vertical
component, with ``v`` the component of ``vector[0][0]``:

============================ ================================ =====
Prediction                   ``m``                            ``e``
============================ ================================ =====
field picture, top field     1                                -1
field picture, bottom field  1                                +1
frame picture, top lines     1 with top_field_first, else 3   -1
frame picture, bottom lines  3 with top_field_first, else 1   +1
============================ ================================ =====

List 0 reads ``forward_dpb`` and list 1 ``backward_dpb``, except that
both lists of a ``PRED_DUAL_PRIME`` command read the forward reference.
In the second field of a P frame (``mpeg2.second_field``) a field of the
parity opposite to the current field is read from ``target_dpb`` instead
of ``forward_dpb``, list 1 of dual prime included. Fetch
commands of field pictures and of the field predictions of frame
pictures have ``field`` set and ``bottom_field`` from the field read,
with rows in field coordinates (``8 mb_y`` in a frame picture,
``16 mb_y``, plus 8 for the lower 16x8 half, in a field picture).

A luma component ``v`` in half samples has the integer part ``v >> 1``
and the phase ``2 (v & 1)``. The chroma vector of 4:2:0 is ``v / 2``
rounded toward zero (ISO/IEC 13818-2, clause 7.6.3.7), with the integer
part ``c >> 1`` and the phase ``4 (c & 1)``. The rectangles follow the
margin rule of hv_mcf, so a luma fetch is 16 or 21 samples wide and 16,
21, 8 or 13 rows high, and a chroma fetch 8 or 9 pairs wide.

``make unit_mvp_m2`` feeds the unit records built from the model's
``MbInfo`` of the streams in ``dv/unit/mvp_m2/streams.txt``: ffmpeg
clips, streams of ``hv_mpeg2_gen`` with field pictures, 16x8, dual
prime, second fields, skips, concealment vectors and large f_codes, and
six damaged streams with concealed macroblocks in I, P and B pictures.
Unused record fields carry random values. Every prediction and fetch
command is compared with one built from the vectors, DPB buffers and
field parities that the model used (``MbRecord`` ``mv`` and ``ref_pic``,
whose vectors the bench checks against ``vector`` and ``dual_prime`` of
``MbInfo``), and every motion record must be pushed after the commands
of its macroblock. Three fixed seeds set the stall rates of the input
and the three outputs per stream, and the engine is cleared once inside
a picture of every stream, which then runs again. The run fails when a
coverage bin (frame, field, dual-prime and 16x8 predictions, split and
merged 16x8, skipped P and B macroblocks of both structures,
second-field reads from ``target_dpb``, the range wrap, the halved
predictor, both field orders, each kind of concealment, concealment
vectors, the engine clear) is not hit.

hv_mvp takes the standard of each picture at ``cmd_pic_start``. In an
MPEG-2 picture the record handshake goes to hv_mvp_m2 instead of the
H.264 derivation stage, and the pushes of hv_mvp_m2 enter the prediction,
fetch and motion queues of hv_mvp in place of those of hv_mvp_cmd. Its
motion record enters the motion queue as a zero ``mb_motion_t``, and
nothing enters the motion-store queue. hv_mvp takes no upper-row or
co-located motion from hv_nbr and writes no upper-row motion in such a
picture, so hv_nbr must offer none there. The ``busy`` output of
hv_mvp_m2 keeps ``mvp_cmd_idle`` low. The parameter ``MPEG2_EN`` of
hv_mvp, which hv_top clears in the avc build, removes the instance, and
every picture is then handled as H.264.

``make unit_mvp`` includes ``unit_mvp_mpeg2``, which runs the C++ bench
of ``unit_mvp_m2`` (its streams, seeds, stall rates, engine clears,
coverage bins and timing cases) around the whole hv_mvp instead of
hv_mvp_m2 and its queues. hv_nbr's two motion inputs are offered
throughout with fixed non-zero records. The run fails on an assertion
if hv_mvp takes either of them, writes upper-row motion or a motion-store
record, raises ``mvp_cmd_error`` or delivers a motion record that is not
zero, besides the command, record-order and idle checks of the bench.
The bound checker of hv_mvp exempts MPEG-2 pictures from its H.264
command shapes and counts only H.264 macroblocks against the motion
writes.

The figures below are measured by ``make unit_mvp_m2_perf`` with no
stalls and every vector at a half-sample position. ``make unit_mvp``
gives the same figures through the whole hv_mvp. The first macroblock
is counted from the cycle its record is taken to the cycle its motion
record is valid at the output of its queue.

================================== ================== ==================
Macroblock                         First macroblock   Each further one
================================== ================== ==================
frame prediction, bi-predicted     10 cycles          7 cycles
frame prediction, forward          8 cycles           5 cycles
field prediction in a frame, bi    15 cycles          12 cycles
dual prime in a frame              15 cycles          12 cycles
16x8 in a field, bi-predicted      15 cycles          12 cycles
skipped P                          8 cycles           5 cycles
intra                              5 cycles           3 cycles
================================== ================== ==================

Field pictures in the parse stage
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A field picture is parsed exactly as a frame picture of ``pic_mbs``
macroblocks in ``height_mbs/2`` rows, so the slice sequencing, neighbour
availability and the upper-row records follow the field's own rows. hv_vld
samples the structure at ``cmd_pic_start``, and the picture then differs
from a frame picture in three ways:

* residual levels of CAVLC and CABAC blocks are placed with the field
  scans (4x4 and 8x8), and hv_cabac takes the field significance and last
  contexts (ctxIdx 277 to 337 and 338 to 398 for 4x4 blocks, 436 to 450 and
  451 to 459 for 8x8 blocks);
* the ``field`` bit of ``mb_info_t`` and of the upper-row record is set
  for every macroblock, concealed ones included, which hv_mvp and hv_dbf
  read;
* ``num_ref_idx_active`` may reach 32 per list. The 5-bit
  ``num_ref_l0_minus1`` and ``num_ref_l1_minus1``, the te(v) and unary
  ref_idx decoders and the valid bits of all 32 list entries per slot
  already cover that range.

The ``field`` bit of ``cabac_mb_t`` stays 0 in a field picture, and the
parse stage sets the record's bit from the picture.

MBAFF frames in the parse stage
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In an MBAFF frame (``structure`` ``PIC_MBAFF``) the parse stage walks the
macroblocks in pair order, the top macroblock and then the bottom one,
pair by pair. ``first_mb`` of a slice is the macroblock address, twice
first_mb_in_slice. The record's ``mb_y`` is twice the pair row plus the
``bottom`` bit, and its ``field`` bit is the pair's
mb_field_decoding_flag.

mb_field_decoding_flag is read by the top macroblock of a pair, and by
the bottom one when the top one was skipped. A pair whose two macroblocks
are skipped takes the flag of the left pair, else of the pair above, else
frame. The flag that the bottom macroblock reads applies to the whole
pair, so a skipped top macroblock must learn it before its record leaves.
In CAVLC it takes the flag from the bit that follows mb_skip_run, which is
the flag the bottom macroblock reads next. In CABAC it reads the bottom
macroblock's mb_skip_flag right after its own and, when the bottom
macroblock is coded, the flag as well. Both skip flags take their
neighbours with the inferred flag, and the bottom macroblock then starts
at mb_type (or at end_of_slice_flag when it is skipped). The CABAC flag
uses ctxIdx 70 to 72, with one increment for a field pair on the left and
one for a field pair above, and end_of_slice_flag follows the bottom
macroblock of a pair only.

The neighbours A and B of a macroblock follow clause 6.4.12.2 of ITU-T
H.264. The parse stage keeps the right column of both macroblocks of the
left pair and the bottom row of the current pair's top macroblock, and
hv_nbr delivers the pair record of the pair above with the top
macroblock's fields in ``cabac.pair_top`` and ``cabac.pair_top_syn``. Both
macroblocks of a pair receive the same bundle. The neighbours are taken
once the field flag is known. In CABAC this takes a cycle without a bin
after the flag, so an MBAFF macroblock spends one cycle more than a frame
macroblock.

============== ======================== ==========================
Current        A (left, 4x4 row ``r``)  B (above)
============== ======================== ==========================
frame, top     left pair top, row r     pair above, bottom
frame, bottom  left pair bottom, row r  own top macroblock
field, top     left pair top, row r     pair above, top if field
field, bottom  left pair bottom, row r  pair above, bottom
============== ======================== ==========================

The table holds when the left pair has the current pair's structure. A
frame macroblock beside a field pair takes row ``r/2`` (top) or ``r/2 + 2``
(bottom) of the left pair's top macroblock. A field macroblock beside a
frame pair takes rows 0 and 2 of the left pair's top macroblock for its
rows 0 and 1, and rows 0 and 2 of the bottom macroblock for its rows 2
and 3. Chroma rows and 8x8 rows follow the same luma positions. These
rules feed nC of CAVLC, the intra prediction mode predictors and every
ctxIdxInc of CABAC that reads A or B. The above neighbour of a frame
bottom macroblock is its own top macroblock, so it is always available,
and its corner is available with the left pair.

A field macroblock places its residual with the field scans and, in
CABAC, takes the field significance and last contexts, exactly as a field
picture does. Its ref_idx indexes the fields of the lists, so the active
count is doubled for the te(v) range, the CABAC binarisation and the
range check, and index ``i`` is checked against list entry ``i/2``. In the
first mvd bin of CABAC the vertical absMvdComp of a frame neighbour is
halved for a field macroblock and that of a field neighbour doubled for a
frame macroblock. For the ref_idx context of a frame macroblock a field
neighbour counts as referring to an index above 0 only when its index is
above 1 (refIdxZeroFlagN of clause 9.3.3.1.1.6), because a field index
names half a frame entry.

Concealment inside an MBAFF frame walks macroblocks, not pairs.

Reference cache
~~~~~~~~~~~~~~~

hv_mcf holds 16 KB of reference samples in 256 lines of 64 bytes. A line
is four consecutive row slots of one macroblock, 16 luma samples or 8
Cb/Cr pairs wide, so it is 64 contiguous bytes of the macroblock-tiled
layout. In a stream with field-separated macroblocks a line holds four
rows of one parity, and otherwise two rows of each parity. Lines are
indexed by buffer, plane, line column (the macroblock column) and line
row. A luma macroblock holds four line rows and a chroma macroblock two.

The rows of a command are frame rows, or with ``field`` set the rows of
the field that ``bottom_field`` names, in every stream. The clamp stage
places the command's rows in storage by one of four maps, chosen by
``field`` and the ``interlaced`` bit of ``cmd_pic_cfg``. In the table,
row ``y`` of the access, after clamping, lies in macroblock row ``m`` at
row slot ``s`` (integer division), and ``p`` is 1 for the bottom field
and 0 otherwise.

============= ====== ================ ============= ======================= =====================
Map           Access Storage          ``m`` (luma,  ``s``, luma             ``s``, chroma
                                      chroma)
============= ====== ================ ============= ======================= =====================
``MAP_FRAME`` frame  frame order      y/16, y/8     y mod 16                y mod 8
``MAP_FIELD`` field  field-separated  y/8, y/4      8p + y mod 8            4p + y mod 4
``MAP_SPLIT`` frame  field-separated  y/16, y/8     8 (y mod 2) +           4 (y mod 2) +
                                                    (y mod 16)/2            (y mod 8)/2
``MAP_WEAVE`` field  frame order      y/8, y/4      2 (y mod 8) + p         2 (y mod 4) + p
============= ====== ================ ============= ======================= =====================

Frame and field accesses to one buffer therefore share its lines. A
field access is clamped to the rows of its field, 8 ``height_mbs`` luma
and 4 ``height_mbs`` chroma rows. Field commands of a stream without
field-separated macroblocks come from the field and dual-prime
predictions of MPEG-2 frame pictures. A ``MAP_WEAVE`` command also needs
the row of the other parity beside each of its rows, so its lines are
filled in long bursts and a prediction from the other field of the same
rows finds them valid.

The cache is 4-way set-associative with 64 sets. The set index is the
low two bits of the line column and the low four bits of the line row,
the latter XORed with the low three bits of the DPB index and the plane
bit. A command reads at most three line columns and spans less than 16
line rows, so its lines always fall into different sets. The data sits
in four banks, one per line column modulo four, so every row of a
command is read from up to three banks in one cycle. Each bank is two
``hv_ram_1r1w`` of 128 words of 128 bits, one for the even and one for
the odd stored rows of its lines, so two consecutive stored rows are
read in the same cycle. Tags, per-row valid bits, the last user of each
line and the row error flags are held in flops.

============================== =================================================
Parameter                      Value
============================== =================================================
line                           16 luma samples or 8 chroma pairs by 4 rows
sets, ways                     64, 4
data banks                     4 of 2 x 128 x 128 bits
tag lookups                    2 lines of one column per cycle
fetch command queue            16 commands, then 16 looked-up commands
outstanding fills              32 bursts of 1 to 16 beats
output queue                   8 transfers
============================== =================================================

A command passes three stages. The first clamps the rectangle to the
picture, finds its line columns and macroblock rows and forms the address
of its first macroblock. The tag stage then walks the command's lines
column by column and top to bottom, two lines of one column per cycle,
and compares the four ways of both sets at once. The two lines are
consecutive in the walk and may belong to different macroblock rows. A
column with an odd number of lines ends with a single line, so a pair
never spans two columns. Because the sets of a command are distinct, the
two lookups of a cycle never meet in a set.

A hit marks the rows the command needs as valid and records the command
as the line's last user. A miss takes an empty way or else a way whose
last user has already been served, in rotating order. When the first
line of a pair replaces a line, the rotation of the second line starts
one way later, so a pair chooses exactly the ways that two single
lookups would. Both lines can take the same way number of their own sets.
When either line of a pair finds every way of its set pinned, the pair
waits.

The rows that were missing are requested, from the first to the last
missing row of the line, so a valid row between two missing ones is read
again. Missing rows of consecutive lines of one macroblock are merged
into one burst (at most 16 beats for luma, 8 for chroma), across the two
lines of a pair as well as from one pair to the next. Every burst is
placed in a 32-entry fill queue in request order, and its beats are
written into the banks as they return. A pair can close up to three
bursts, so the fill queue takes a pair only while it has room for three.

The tag stage runs up to 16 commands ahead of the row side, so the
fills of the next commands are issued while the rows of the current one
are read. A line whose last user is still queued is pinned and is never
chosen as a victim. When every way of a set is pinned the lookup waits,
and because the oldest queued command never waits for a later one, the
wait ends once the row side has served the commands ahead. A command
records the fill queue position after its own bursts, and the row side
starts it only when every burst up to that position has been written.
It then sends one transfer per cycle. A rectangle of at most 13
samples a row sends rows y and y + 1 in one transfer. In ``MAP_FRAME``
and ``MAP_FIELD`` their row slots differ in the low bit, or are the same
slot after clamping, so both come from the two RAMs of each bank at once.
In ``MAP_SPLIT`` and ``MAP_WEAVE`` the two rows share a RAM, and each
transfer of such a rectangle takes two cycles.

The walk takes one cycle for every two lines of a column. A 13x13 luma
rectangle covers four line rows, so it takes 2 cycles in one line column
and 4 across two, against its 7 transfers. A 9x9 luma rectangle covers
three line rows and takes 2 or 4 cycles against 5 transfers, and a chroma
rectangle of 3 pairs by 3 rows takes 1 or 2 cycles against 2 transfers.
In a stream without field-separated macroblocks the row side therefore
sets the rate for every rectangle size that hv_mvp issues, except a
chroma rectangle of 2 rows that spans two line columns, which takes 2
cycles for its single transfer. The figures below are measured by ``make
unit_mcf`` with every line a hit and the same command repeated. The
``MAP_WEAVE`` rows are bottom field commands in a picture stored in frame
order, and 21x13 is the luma rectangle of an MPEG-2 field prediction with
a half-sample phase in both directions.

============ ============= ============= ==================== ===============
Rectangle    Map           Line columns  Transfers per cycle  Rows per cycle
============ ============= ============= ==================== ===============
21x21 luma   ``MAP_FRAME`` 2             1.00                 1.00
13x13 luma   ``MAP_FRAME`` 2             1.00                 1.86
9x9 luma     ``MAP_FRAME`` 1             1.00                 1.80
21x13 luma   ``MAP_WEAVE`` 2             1.00                 1.00
13x13 luma   ``MAP_WEAVE`` 2             0.54                 1.00
9x9 luma     ``MAP_WEAVE`` 1             0.56                 1.00
============ ============= ============= ==================== ===============

``make unit_mcf`` also measures a bi-predicted macroblock of sixteen 4x4
partitions with every phase fractional and every line a hit. Each
partition has its own vectors, chosen so that every 9x9 luma rectangle
spans two line columns and every 3x3 chroma rectangle two line columns
and two line rows. Its 64 fetch commands (32 luma and 32 chroma) take
224 cycles per macroblock, one for each of the 224 transfers that
hv_interp takes for the same macroblock.

Each row is clamped to the picture before the line address is formed,
and each sample is clamped in the same way, so a vector far outside the
picture returns the edge samples and no read leaves the planes of the
named buffer. A row carries ``error`` when
one of the stored rows it used was written from a beat with an error
response. A command may be up to 24 luma samples or 12 chroma pairs wide
and up to 24 luma or 12 chroma rows high.

A command whose DPB index is 17 or above, or whose ``dpb_valid`` bit in
``cmd_fence_cfg`` is clear, names no buffer. It looks up no line and
requests no fill, and its rows carry 128 in every sample inside its width,
with ``error`` set. The clamp stage pulses ``mcf_cmd_dpb_error`` once for
the command, and hv_top joins the pulse with the fence error of hv_mif,
so the picture completes with FENCE_ERROR.

``cmd_mcf_invalidate`` empties every line. hv_cmd raises it for one cycle
after it commits to the next picture, when the pipeline is idle and
before ``cmd_pic_start``. A DPB buffer is reassigned (at open) or
rewritten (as a picture's target) only between pictures, so no line
outlives a change of its buffer. ``cmd_pic_start`` drops every command,
lookup and row that hv_mcf holds, a row on offer to hv_interp included,
together with fills that are not yet requested, but leaves the lines
alone. Bursts already requested still return, and their beats are
dropped, so no line is written from them. ``cmd_eng_clear`` does both and
also clears the counters. hv_mcf is idle when it holds no command or row
and no burst is outstanding. The bound checker asserts that an
invalidate without a picture start or engine clear comes only while
hv_mcf is idle, because a lookup in flight would otherwise mark a line
valid after it.

======================= ===== ===================================================
Port                    Dir.  Content
======================= ===== ===================================================
``mvp_mcf_fetch``       in    ``fetch_cmd_t``, with ``mvp_mcf_fetch_valid`` and
                              ``mcf_mvp_fetch_ready``
``mcf_interp_row``      out   ``ref_row_t``, with ``mcf_interp_row_valid`` and
                              ``interp_mcf_row_ready``
``mcf_mif_rd_req``      out   ``mem_req_t``, with ``mcf_mif_rd_req_valid`` and
                              ``mif_mcf_rd_req_ready``
``mif_mcf_rd_rsp``      in    ``mem_rdata_t``, with ``mif_mcf_rd_rsp_valid``
``cmd_pic_cfg``         in    picture size, interlace flag and chroma plane offset
``cmd_fence_cfg``       in    DPB buffer bases and their ``dpb_valid`` bits
``cmd_mcf_invalidate``  in    empties every line
``mcf_cmd_dpb_error``   out   pulse for a command of a buffer that is not assigned
``mcf_bytes_read``      out   bytes of the bursts accepted by hv_mif, 32 bits
``mcf_bursts``          out   bursts accepted by hv_mif, 32 bits
``mcf_cmd_idle``        out   no work held and no fill outstanding
======================= ===== ===================================================

hv_mif accepts up to 32 outstanding reads from ``RD_MCF``. The fill
queue raises a request whenever it holds one and takes every beat without
a ready, so a lower limit only delays fills.

Inverse transform
-----------------

8x8 IDCT
~~~~~~~~

MPEG-2, MPEG-4 and JPEG blocks are inverse transformed by ``hv_itq_idct``,
a part of hv_itq that the three standards share. Their specifications
leave the IDCT arithmetic open within the accuracy of IEEE Std 1180-1990,
so the integer algorithm below defines the residuals, and the reference
model (``hv::idct8x8``) computes it bit for bit. The MPEG-2 mismatch
control and the level shifts and clipping of the standards are applied
outside it. hv_itq instantiates it in its JPEG path (see JPEG blocks
below), and MPEG-2 and MPEG-4 blocks do not reach it yet.

The input is a block of coefficients ``X[v][u]`` in [-2048, 2047], where
``v`` is the vertical and ``u`` the horizontal frequency. Both passes use
one 8-point transform, which takes eight integers ``i0`` to ``i7`` and
gives ``s0`` to ``s7`` with the constants of the table below:

.. code-block:: text

   a0 = 2048 * (i0 + i4)           a1 = 2048 * (i0 - i4)
   b0 = W2 * i2 + W6 * i6          b1 = W6 * i2 - W2 * i6
   e0 = a0 + b0    e1 = a1 + b1    e2 = a1 - b1    e3 = a0 - b0
   o0 = W1 * i1 + W3 * i3 + W5 * i5 + W7 * i7
   o1 = W3 * i1 - W7 * i3 - W1 * i5 - W5 * i7
   o2 = W5 * i1 - W1 * i3 + W7 * i5 + W3 * i7
   o3 = W7 * i1 - W5 * i3 + W3 * i5 - W1 * i7
   s[k] = e[k] + o[k]    s[7 - k] = e[k] - o[k]    for k = 0 to 3

====== ===== ====================================
Weight Value Definition
====== ===== ====================================
W1     2841  round(2^11 * sqrt(2) * cos(pi/16))
W2     2676  round(2^11 * sqrt(2) * cos(2pi/16))
W3     2408  round(2^11 * sqrt(2) * cos(3pi/16))
W5     1609  round(2^11 * sqrt(2) * cos(5pi/16))
W6     1108  round(2^11 * sqrt(2) * cos(6pi/16))
W7     565   round(2^11 * sqrt(2) * cos(7pi/16))
====== ===== ====================================

The DC weight 2^11 * sqrt(2) * cos(4pi/16) is exactly 2048. The transform
is therefore 2^12 * sqrt(2) times the orthonormal 8-point IDCT, apart
from the rounding of the weights.

The row pass transforms each row ``v`` (``i[u] = X[v][u]``) into
``S[v][x]`` and keeps ``R[v][x] = (S[v][x] + 128) >> 8``. The column pass
transforms each column ``x`` (``i[v] = R[v][x]``) into ``U[y][x]`` and
gives the residual ``r[y][x] = clip((U[y][x] + 65536) >> 17)``, clipped
to [-256, 255]. ``>>`` is an arithmetic shift, which rounds towards minus
infinity, so each pass adds half of its last bit before shifting. ``R``
holds the row result with four fraction bits and the factor sqrt(2), so
the column shift of 17 removes 2^12 * sqrt(2) * 2^4 * sqrt(2) = 2^17.
Nothing is clipped or saturated between the passes. The words below hold
every value that a block of 12-bit coefficients can produce, so the
arithmetic is exact. A block of zeros gives zeros.

=============================== ===== ===========================
Value                           Bits  Magnitude at most
=============================== ===== ===========================
``X``                           12    2048
``S``                           26    15303 * 2048 + 128
``R``                           18    122424
``U``                           32    15303 * 122424 + 65536
``U >> 17``, before clipping    15    14293
``r``                           9     256
=============================== ===== ===========================

15303 is the sum of the magnitudes of the eight weights of one output
(2 * 2048 + W1 + W2 + W3 + W5 + W6 + W7).

Pipeline
~~~~~~~~

``hv_itq_idct`` takes one row of coefficients per cycle and gives one
column of residuals per cycle, so a block takes eight cycles at each end.
Rows enter in order 0 to 7 and columns leave in order 0 to 7, block after
block. There is no block marker, because the unit counts rows. Lane ``u``
of ``in_coef`` holds ``X[v][u]`` and lane ``y`` of ``out_res`` holds
``r[y][x]``.

============= ==== ================= ==========================================
Port          Dir. Type              Content
============= ==== ================= ==========================================
``clear``     in   logic             drops every row and column held
``idle``      out  logic             no row accepted whose column is not taken
``in_valid``  in   logic             row offered
``in_ready``  out  logic             row taken
``in_coef``   in   8 x 12 bits       one row, signed coefficients
``out_valid`` out  logic             column offered
``out_ready`` in   logic             column taken
``out_res``   out  8 x ``RES_W``     one column, signed residuals
============= ==== ================= ==========================================

The datapath never stalls. A row is taken only while fewer than 16 rows
are pending, a row being pending from its acceptance until its column is
taken, and ``in_ready`` comes from a register. Every column therefore
finds room in the 16-column output queue, which ``out_ready`` alone
empties. With ``out_ready`` held high a row is taken every cycle, column
0 of a block is offered 15 cycles after its row 0 was taken, and
``in_ready`` does not depend on ``in_valid`` or ``out_ready`` in the same
cycle. ``in_ready`` is low while ``rst_n`` is asserted, in the first cycle
after it ends and in a cycle with ``clear``. After ``clear`` or reset the
next row is row 0 of a new block.

============== ====================================================================
Stage          Work
============== ====================================================================
``s0``         input register
``s1``         row pass stage 1: common terms, ``a0`` and ``a1`` with the rounding
               constant, ``b0``, ``b1``, ``o0`` to ``o3``
``s2``         row pass stage 2: ``e``, ``s``, shift by 8
transpose      8 x 8 words of 18 bits
``c0``         column read register
``c1``, ``c2`` column pass stages 1 and 2, shift by 17
queue          clip to [-256, 255], 16 columns of 72 bits
============== ====================================================================

The weights are adder trees over common terms of each input ``i``. The
odd inputs form ``9i`` and ``33i`` and the even inputs 2 and 6 form
``5i`` and ``127i``, each with one adder, and every product is then a sum
of three shifted terms:

.. code-block:: text

   W1 * i = 9i + 9i * 2^8 + 33i * 2^4        W2 * i = 4i + 5i * 2^7 + 127i * 2^4
   W3 * i = 8i + 9i * 2^5 + 33i * 2^6        W6 * i = 4i + 2^10 * i + 5i * 2^4
   W5 * i = 2^10 * i + 9i + 9i * 2^6
   W7 * i = i + 9i * 2^2 + 33i * 2^4

Each of ``o0`` to ``o3`` is written as one sum of twelve terms, which
synthesis builds as a carry-save tree with a single carry-propagate
adder. Stage 2 has two additions, the butterflies ``e`` and ``s``.

The transpose buffer is a single 8x8 array whose orientation flips with
every block. A block written by rows is read by columns in the eight
cycles after its row 7 is written, and the rows of the next block are
written into the columns of the array, column ``k`` in the cycle in which
column ``k`` of the previous block is read or later. Blocks therefore
follow each other without a gap and without a second array. The bound
checker ``hv_itq_idct_chk`` asserts the handshakes, the credit bound,
room in the queue for every column and that a block never completes
while the previous one is still being read.

Verification and results
~~~~~~~~~~~~~~~~~~~~~~~~

``make unit_idct`` compares the RTL with ``hv::idct8x8`` on every column,
and runs the accuracy procedure of IEEE Std 1180-1990 (the same procedure
as ITU-T Rec. H.261, Annex A) on the RTL's own output. The NumPy script
``dv/unit/idct/ieee1180.py`` generates the blocks with the standard's
pseudo-random generator, restarted for each run, for (L, H) = (256, 255),
(5, 5) and (300, 300), each with the sign of every sample as generated
and negated, 10,000 blocks a run. It applies the forward DCT in double
precision, rounds to the nearest integer and clips to [-2048, 2047], and
compares the RTL output with the double-precision IDCT rounded and
clipped to [-256, 255]. The limits are the specification's: a peak error
of at most 1, a mean square error of at most 0.06 at every position and
0.02 overall, and a mean error of at most 0.015 in magnitude at every
position and 0.0015 overall, and a block of zeros must give zeros. The
script prints the peak, mean square and mean error of every position
and run, and fails when a limit is exceeded.

The bit-exact part sends 388 directed blocks (zeros, each single
coefficient at -2048, 2047, -1 and 1, full-scale blocks with the signs of
the basis functions of every output position, which reach the bounds of
the word table, and constant blocks at both ends of the range) and
20,000 random blocks (uniform, all at the range ends, sparse, small and
decaying with frequency) under four kinds of backpressure, with a clear
or a reset in mid-traffic and a row offered in the first cycle after it.

============================= ====== =========== ======== ========== =========
Run (L, H, sign)              Peak   Worst pmse  omse     Worst pme  ome
============================= ====== =========== ======== ========== =========
256, 255, +                   1      0.0148      0.012245 0.0024     -0.000033
256, 255, -                   1      0.0149      0.012263 0.0023     0.000059
5, 5, +                       1      0.0080      0.006328 0.0020     0.000059
5, 5, -                       1      0.0081      0.006339 0.0020     -0.000027
300, 300, +                   1      0.0141      0.011769 0.0036     -0.000181
300, 300, -                   1      0.0140      0.011748 0.0036     0.000227
limit                         1      0.06        0.02     0.015      0.0015
============================= ====== =========== ======== ========== =========

================================================================ ===============
Result of ``make unit_idct``                                     Value
================================================================ ===============
columns compared with the model, seed 1                          133,235, all equal
accuracy blocks run through the RTL                              60,001
interval per block without backpressure (388 blocks)             8.04 cycles
row 0 taken to column 0 taken                                    15 cycles
================================================================ ===============

MPEG and JPEG inverse quantisation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``hv_itq_mq`` turns one 8x8 block of quantised levels of MPEG-2, MPEG-4
Simple profile or baseline JPEG into the coefficients that
``hv_itq_idct`` takes. The parse stage has already placed the levels in
raster order and, for JPEG and the MPEG-4 intra DC, added the DC
prediction. hv_itq instantiates it in its 8x8 path with ``std`` set to
``MQ_JPEG`` or ``MQ_MPEG2``. MPEG-4 blocks do not reach it yet.

Each block comes with a record (``mq_blk_t`` in ``hv_itq_mq_pkg``),
which is sampled with row 0 of the block.

================ ====== ===================================================
Field            Bits   Meaning
================ ====== ===================================================
``std``          2      ``MQ_MPEG2``, ``MQ_MPEG4`` or ``MQ_JPEG``
``intra``        1      intra block (MPEG-2 and MPEG-4)
``chroma``       1      chroma block, selects the MPEG-4 chroma dc_scaler
``short_header`` 1      MPEG-4 short video header, intra DC scaler 8
``q_scale_type`` 1      MPEG-2 q_scale_type
``quant``        5      quantiser_scale_code (MPEG-2) or QP (MPEG-4)
``dc_precision`` 2      MPEG-2 intra_dc_precision (0 to 3)
``table_index``  2      JPEG quantisation table (0 to 3)
================ ====== ===================================================

Arithmetic
^^^^^^^^^^

The input level ``L[k]`` of raster position ``k = 8v + u`` is a 12-bit
signed integer. Every standard first forms an unsaturated value ``F''[k]``
as given below and then saturates it to ``F'[k]`` in [-2048, 2047].
``W[t][k]`` is byte ``64t + k`` of the table store. Division is exact
integer arithmetic on the full product, truncated towards zero.

=========================== ===========================================================
Case                        ``F''[k]``
=========================== ===========================================================
MPEG-2 intra, ``k = 0``     ``L * (8 >> intra_dc_precision)``
MPEG-2, other               ``((2L + s) * W[t][k] * qs) / 32``
MPEG-4 intra, ``k = 0``     ``L * dc_scaler``
MPEG-4, other, ``L = 0``    0
MPEG-4, other, ``L != 0``   ``sign(L) * (QP * (2|L| + 1) - e)``
JPEG                        ``L * W[table_index][k]``
=========================== ===========================================================

For MPEG-2 (ISO/IEC 13818-2 clause 7.4), ``s`` is 0 in an intra block
and ``sign(L)`` (-1, 0 or 1) in a non-intra block, ``t`` is 0 for an
intra block and 1 for a non-intra block, and ``qs`` is the
quantiser_scale of ``quant``. With ``q_scale_type`` 0 it is
``2 * quant``. With ``q_scale_type`` 1 it is the non-linear mapping
below, held as a constant table. Code 0 is forbidden and gives 0 in both
mappings.

============ ======================================
Codes        quantiser_scale (``q_scale_type`` 1)
============ ======================================
1 to 8       1 to 8
9 to 16      10, 12, ..., 24
17 to 24     28, 32, ..., 56
25 to 31     64, 72, ..., 112
============ ======================================

The MPEG-2 mismatch control follows the saturation. When the sum of the
64 values ``F'`` is even, bit 0 of ``F'[63]`` is inverted, which is the
standard's subtraction of 1 from an odd value and addition of 1 to an even
one. The result stays in [-2048, 2047].

For MPEG-4 the second inverse quantisation method of ISO/IEC 14496-2
clause 7.4.4 is used, which is the only one of the Simple profile. ``e``
is 1 when QP is even and not 0, and 0 otherwise. The intra DC scaler is 8
with the short video header and otherwise depends on QP as in the
standard's dc_scaler table. QP 0 is forbidden and gives a scaler of 8.
There is no mismatch control.

=============== ================= =====================
QP              Luma dc_scaler    Chroma dc_scaler
=============== ================= =====================
1 to 4          8                 8
5 to 8          ``2 * QP``        ``(QP + 13) / 2``
9 to 24         ``QP + 8``        ``(QP + 13) / 2``
25 to 31        ``2 * QP - 16``   ``QP - 6``
=============== ================= =====================

For JPEG (ITU-T T.81 clause A.3.4, with the dequantisation of clause
F.2.1.4) every position is multiplied by its table entry, the DC as well.
A baseline stream codes a DC value of up to 11 bits and AC levels of up
to 10 bits with table entries up to 255, so a product can reach
2047 * 255 = 521,985 in magnitude, and such values are saturated. An
encoder that rounds the DCT of 8-bit samples (at most 1024 in magnitude)
to the nearest multiple of the table entry produces products of at most
1024 + 128, so only levels that no such encoder writes are saturated.
The parse stage must limit a predicted DC to [-2048, 2047] before it is
sent.

Table store
^^^^^^^^^^^

The store holds four 64-byte tables in flops (2,048 bits) and is written
over a table-write port that takes the ``tbl_wr_t`` words of the
table-write bus with ``table_id`` ``TBL_QUANT``. Word ``a`` (``addr`` 0 to
63) holds bytes ``4a`` to ``4a + 3``, the lowest in ``data[7:0]``, which
is the order of the D_QUANT table in memory. Words with a higher address
and words of other tables are ignored. MPEG-2 and MPEG-4 use tables 0
(intra matrix) and 1 (non-intra matrix), so their 128-byte D_QUANT table
is written to words 0 to 31. JPEG uses all four. The store has no reset
and keeps its contents through ``rst_n`` and ``clear``. It must be
written after power-up and must not be written while a block that uses
it is in the unit. The MPEG-4 Simple profile reads no table.

Quantiser pipeline
^^^^^^^^^^^^^^^^^^

================ ==== ================= ==========================================
Port             Dir. Type              Content
================ ==== ================= ==========================================
``clear``        in   logic             drops every row held
``idle``         out  logic             no row accepted that has not left
``tbl_wr_valid`` in   logic             table word written
``tbl_wr``       in   ``tbl_wr_t``      table word
``in_valid``     in   logic             row offered
``in_ready``     out  logic             row taken
``in_blk``       in   ``mq_blk_t``      record, sampled with row 0
``in_level``     in   8 x 12 bits       one row of levels, lane ``u`` holds ``u``
``out_valid``    out  logic             row of coefficients offered
``out_ready``    in   logic             row taken
``out_coef``     out  8 x 12 bits       one row of coefficients
================ ==== ================= ==========================================

Rows enter in order 0 to 7 and leave in the same order, one per cycle,
and the unit counts rows, so a block has no marker. The credit scheme of
``hv_itq_idct`` is used. A row is taken only while fewer than 16 rows are
pending, ``in_ready`` comes from a register and the datapath never
stalls, so every row finds room in the 16-row output queue. ``in_ready``
is low while ``rst_n`` is asserted, in the first cycle after it ends and
in a cycle with ``clear``, and the next row after either is row 0.

The product ``(2|L| + s) * W * qs`` of a 13-bit, an 8-bit and a 7-bit
factor is split over two stages, so no stage holds more than a 13x8 or a
21x7 multiply in each lane. Every standard uses the same two multipliers,
with the factors in the table below. Signs are carried beside the
magnitudes and applied after the saturation, so the division by 32
truncates towards zero as a plain shift of the magnitude.

==================== ================== ====================== ====== =====
Case                 Factor 1           Factor 2               Scale  Shift
==================== ================== ====================== ====== =====
MPEG-2 intra DC      ``|L|``            ``8 >> precision``     1      0
MPEG-2 other         ``2|L| + |s|``     ``W[t][k]``            ``qs`` 5
MPEG-4 intra DC      ``|L|``            dc_scaler              1      0
MPEG-4 other         ``2|L| + 1``       QP                     1      0
JPEG                 ``|L|``            ``W[table_index][k]``  1      0
==================== ================== ====================== ====== =====

============== ==============================================================
Stage          Work
============== ==============================================================
``s0``         input register, record of the block
``s1``         magnitudes, table row read, quantiser_scale and DC scaler
``s2``         factor 1 by factor 2 (21 bits)
``s3``         by the scale (28 bits)
``s4``         shift, the MPEG-4 decrement ``e``, magnitude limited to 2048
``s5``         sign and saturation, parity of the row
``s6``         mismatch control on row 7 of an MPEG-2 block
queue          16 rows of 96 bits
============== ==============================================================

The parity of the block is accumulated from the saturated values of rows
0 to 6, so bit 0 of coefficient 63 is set in the cycle in which row 7
leaves ``s6`` without holding the block. The bound checker
``hv_itq_mq_chk`` asserts the handshakes, that the credits equal the rows
in the stages and the queue, room in the queue for every row, and that
every MPEG-2 block leaves with an odd sum.

Verification and results
^^^^^^^^^^^^^^^^^^^^^^^^

``make unit_mq`` compares every row of the RTL with ``hv::mq_dequant``
(``dv/model/hv_mq.cpp``), which is written from the arithmetic above. It
first checks the model against twelve MPEG-2 blocks whose coefficients
were worked out from the formulas of ISO/IEC 13818-2 clause 7.4, covering
both quantiser_scale mappings, the intra DC multipliers, truncation of
negative values, saturation at both ends and the mismatch control, and
runs them through the RTL as well. The directed set has, under four kinds
of input stalls and output backpressure, every quantiser_scale_code with
both mappings for intra and non-intra blocks, every intra_dc_precision
with the DC at both ends of its range, every QP of MPEG-4 for intra and
non-intra, luma and chroma blocks with and without the short video
header, every JPEG table, all-zero blocks of every standard and blocks at
the level extremes, with new random matrices for each set. 40 rounds of
500 random blocks, each with new tables, follow, with a reset or a clear
in mid-traffic and a row offered in the first cycle after it. The test
fails if no block saturates, if the mismatch control never acts, or if no
block has an odd sum before saturation and an even one after it.

================================================================ ===============
Result of ``make unit_mq``, seed 1                               Value
================================================================ ===============
rows compared with the model                                     144,534, all equal
blocks queued (some dropped by the resets and clears)            34,748
blocks with a saturated coefficient                              23,062
blocks where the mismatch control acted                          6,839
of them, even only after saturation                              1,693
interval per block without backpressure (674 blocks)             8.01 cycles
================================================================ ===============

JPEG blocks
~~~~~~~~~~~

hv_itq sends an ``MB_INTRA_DCT`` record of a JPEG picture through its own
8x8 path (``hv_itq_jpeg``), which reads the same coefficient banks as the
H.264 path and pushes into the same output queue. The picture's sampling
(``chroma``) and ``jpeg.quant_table`` are sampled at ``cmd_pic_start``.
The 8x8 blocks of the MCU are taken in the order of the record table
(luma ``b8`` 0 upwards, then Cb and Cr), and each block goes row by row
through ``hv_itq_mq`` and ``hv_itq_idct``:

============== ==============================================================
Step           Work
============== ==============================================================
row read       one bank read per row, the left quadrant from one memory and
               the right one from the other (luma quadrants start at an even
               block index and chroma ones at an odd one)
levels         an unsent quadrant gives zeros, a level outside
               [-2048, 2047] is saturated to the nearer end
row queue      4 rows, so a read is issued only with room for its row
quantiser      ``MQ_JPEG`` with the table that ``jpeg.quant_table`` names for
               the block's component (0 luma, 1 Cb, 2 Cr)
IDCT           columns leave clipped to [-256, 255]
assembly       one 8x8 array of residuals
============== ==============================================================

The two left quadrants of a block are pushed once its column 3 has
arrived and the two right ones after column 7, top before bottom, so the
residual blocks of an 8x8 block ``4*b8`` leave in the order ``4*b8``,
``4*b8 + 2``, ``4*b8 + 1``, ``4*b8 + 3`` (and likewise from 16 and 20 for
Cb and Cr). A block's right quadrants always leave before the next
block's left ones. A column is taken only while its half of the array has
no quadrant waiting, which is the only backpressure on the IDCT. Every
quadrant of every 8x8 block of the MCU is sent, so ``res_sent`` is the
sampling's mask: gray ``0x00000F``, 4:2:0 ``0xFFFFFF``, 4:2:2
``0xFF00FF`` and 4:4:4 ``0xFF000F``. The record follows the last
quadrant. One MCU is in the path at a time.

Both paths share the output queue, so the sequencer starts an MCU only
when every beat that the H.264 path has issued has been pushed, and takes
the next record only after the MCU's record has been pushed. An
``MB_CONCEAL`` record of a JPEG picture passes as in H.264, with no
blocks. The H.264 cycle figures of ``make unit_itq`` are the same as
before the JPEG path was added. An ``MB_INTRA_DCT`` record of a picture
that is neither MPEG-2 nor JPEG (MPEG-4, which is not built) takes the
JPEG quantiser.

``make unit_itq`` runs 40 JPEG pictures after the H.264 pictures, ten of
each sampling, with new tables for every picture (entries up to 1, 16,
64 or 255) written over the table-write bus among words beyond the store,
and every component's table number drawn from 0 to 3. The MCUs have DC
levels at both ends of the 12-bit range, AC levels up to 1,023, a few
levels beyond 12 bits, and unsent quadrants over stale bank contents.
Every tenth MCU is concealed, a third of the pictures mix in H.264
macroblocks of every kind so that the paths hand the queue over, and
pictures run with an engine clear, input gaps and output backpressure. In
a quarter of them the output is ready in 3 % of the cycles, so the queues
of the path fill back to the row reads, and the bound checker asserts
that every row read finds room in the row queue.
The expected residuals come from ``hv::mq_dequant`` and
``hv::idct8x8`` on the saturated levels. The test fails unless every
sampling, every table number of every component, a saturated level, a
clipped residual and an unsent quadrant have been seen.

=============================================================== ==========
Result of ``make unit_itq``, seed 1, every quadrant sent        Cycles
=============================================================== ==========
interval per 4:2:0 MCU (6 blocks)                               80.0
interval per 4:2:2 MCU (4 blocks)                               64.0
interval per 4:4:4 MCU (3 blocks)                               56.0
interval per gray MCU (1 block)                                 40.0
=============================================================== ==========

MPEG-2 blocks
~~~~~~~~~~~~~

In an MPEG-2 picture every record except ``MB_CONCEAL`` takes the 8x8
path, intra and inter alike, and a concealed one passes as in H.264 with
no blocks. The path then lays out the macroblock as a 4:2:0 MCU, whatever
``chroma`` says, and transforms only the coded 8x8 blocks, those whose
quadrant 0 was sent, in the order of the record table. A skipped
macroblock or one without coded blocks therefore sends its record alone.
``res_sent`` names the four quadrants of every coded block, and the
quadrants of one block leave in the order given for JPEG. The quantiser
record of every block is built from the picture and the macroblock:

====================== =============================================================
Field of ``mq_blk_t``  Value
====================== =============================================================
``std``                ``MQ_MPEG2``
``intra``              ``kind`` is ``MB_INTRA_DCT``
``quant``              bits 4 to 0 of ``qp_y`` (quantiser_scale_code)
``q_scale_type``       ``mpeg2.q_scale_type`` of the picture
``dc_precision``       ``mpeg2.intra_dc_precision`` of the picture
``table_index``        0 (intra matrix, ``TBL_QUANT`` words 0 to 15) for intra blocks,
                       1 (non-intra matrix, words 16 to 31) otherwise
====================== =============================================================

The picture fields are sampled at ``cmd_pic_start`` and the macroblock
fields when the path starts, and they hold until the record has left,
because only one macroblock is in the path at a time. The quantiser
applies the mismatch control to every block that it transforms, so to
every coded block and to no other. The parameter ``MPEG2_EN`` (1 by
default) keeps this logic, and the avc build sets it to 0, so its hv_itq
treats an MPEG-2 picture as H.264.

``make unit_itq`` runs the MPEG-2 streams of
``dv/unit/m2data/m2_unit_clips.txt`` after the JPEG pictures. They are
clips of the model's own lists (ffmpeg's mpeg2video encoder and the
stream writer ``hv_mpeg2_gen``) and three damaged copies from its error
list, made by ``make unit_m2_clips``. The bench decodes each stream with
``hv::mpeg2::Model`` and sends every macroblock of a picture with the
model's levels and ``coef_sent``, and compares every residual and
``res_sent`` with the model's record, under random input gaps and output
backpressure (ready in 100, 60, 20 or 3 % of the cycles), with an engine
clear in about one picture of ten. The streams cover both
q_scale_types, intra_dc_precision 0 to 2, loaded intra and non-intra
matrices, field DCT, the alternate scan, skipped and concealed
macroblocks and coded macroblocks with uncoded blocks, and the test fails
unless each of these has been seen. intra_dc_precision 3, which Main
profile does not allow, occurs in none of the streams.

============================================================ ============
Result of ``make unit_itq``, seed 1                          Value
============================================================ ============
MPEG-2 pictures and macroblocks compared                     109, 11,836
interval per intra macroblock, 6 blocks coded, no stalls     80.0 cycles
============================================================ ============

Reconstruction
--------------

hv_ipred reconstructs every macroblock as its 24 blocks in block order.
Each block is predicted, the residual block of the same index is added
(zero when the block was not sent) and the sum is clipped to [0, 255].
Intra blocks are predicted from the unit's own left column and the
unfiltered rows served by hv_nbr, each as soon as the block before it is
reconstructed. Inter blocks take the predicted block from hv_interp and
need no feedback, so one block is issued per cycle.

====================================== ============================ ===============
Macroblock                             Prediction                   Residual
====================================== ============================ ===============
I4x4, I8x8, I16x16                     intra modes                  as sent
I_PCM                                  zero                         samples as sent
P, B, P_Skip, B_Skip                   hv_interp blocks             as sent
concealed, ``conceal_ref_valid`` set   hv_interp blocks             zero
concealed, ``conceal_ref_valid`` clear Intra16x16 DC and chroma DC  zero
``MB_INTRA_DCT``, JPEG picture         128                          as sent
``MB_INTRA_DCT``, MPEG-2 or MPEG-4     0                            as sent
concealed MCU of a JPEG picture        DC of the left MCU           zero
concealed MPEG-2 macroblock,           DC of the left macroblock    zero
``conceal_ref_valid`` clear
====================================== ============================ ===============

A concealed macroblock predicted by DC takes every decoded neighbour
inside the picture, whatever its slice or kind. In monochrome pictures
blocks 16 to 23 are sent with every sample at 128 for every kind, and
the predicted chroma blocks of hv_interp are taken and dropped.

In a JPEG picture the rows above are never used, whatever hv_nbr
answers, and the left column of the next MCU is taken from the last
column of the current one: column 7 of luma blocks 1 and 3 in gray and
4:4:4 pictures, and column 15 otherwise. A concealed MCU is predicted by
the DC rules with the left MCU as the only neighbour, or with 128 in
every sample when it is in column 0. Luma takes the mean of the left
column over the MCU's own rows, 16 in 4:2:0 and 8 otherwise, and every
one of the 16 luma blocks is filled with it. Each chroma 4x4 block takes
the mean of the four left samples of its own rows, as the chroma DC rule
does without the row above. With ``L`` the left column of a component:

=============== ====================================================
Block           Prediction
=============== ====================================================
luma, 4:2:0     ``(L[0] + ... + L[15] + 8) >> 4``
luma, other     ``(L[0] + ... + L[7] + 4) >> 3``
chroma, upper   ``(L[0] + L[1] + L[2] + L[3] + 2) >> 2`` (blocks 16, 17, 20, 21)
chroma, lower   ``(L[4] + L[5] + L[6] + L[7] + 2) >> 2`` (blocks 18, 19, 22, 23)
=============== ====================================================

Every block of an MCU is reconstructed and sent, including the blocks
outside it (luma blocks 4 to 15 of an 8x8 MCU, for example), which the
writer drops.

MPEG-2 pictures are reconstructed as H.264 inter pictures are, with the
differences below. An ``MB_INTRA_DCT`` block is predicted as 0, the rows
above are never used, and a concealed macroblock without a copy is
predicted as a concealed 4:2:0 MCU of a JPEG picture, from the last
column of the left macroblock alone, or 128 in column 0. ``MB_P_SKIP``
and ``MB_B_SKIP`` macroblocks add no residual, whatever ``res_sent``
says. With ``dct_field`` set, row ``r`` of luma 8x8 blocks 0 and 1 is
placed on macroblock row ``2r`` and row ``r`` of blocks 2 and 3 on row
``2r + 1``. Luma 4x4 block ``k`` then takes rows ``2h`` and ``2h + 1``
(``h`` is bit 1 of ``k``) of residual block ``t`` and of residual block
``t + 8``, interleaved, where ``t`` has bit 2 of ``k`` in bit 2, bit 3
of ``k`` in bit 1 and bit 0 of ``k`` in bit 0. A residual block that was
not sent gives zeros on its rows.

The residual banks are therefore held in two memories of 32 words, one
for luma blocks 0 to 7 and Cb, the other for luma blocks 8 to 15 and Cr,
each with both banks. Every block is read from both in the same cycle,
so a field-DCT block costs no extra cycle. The parameter ``MPEG2_EN``
(1 by default, 0 in the avc build) keeps the placement and the MPEG-2
rules.

The inter links are valid/ready handshakes with these ports:

=========================== ====== ================ ===================================
Port                        Dir.   Type             Content
=========================== ====== ================ ===================================
``interp_ipred_pred_valid`` in     logic            predicted block offered
``ipred_interp_pred_ready`` out    logic            predicted block taken
``interp_ipred_pred``       in     ``pix_blk_t``    block index and 16 predicted samples
``mvp_ipred_mot_valid``     in     logic            motion record offered
``ipred_mvp_mot_ready``     out    logic            motion record taken
``mvp_ipred_mot``           in     ``mb_motion_t``  motion record of one macroblock
=========================== ====== ================ ===================================

hv_interp must send exactly 24 blocks, in block order 0 to 23, for each
inter or copy-concealed macroblock and none for any other. hv_ipred takes
a block in the cycle it issues that block for reconstruction, so the
blocks of a later macroblock wait at hv_interp's output. Note that
``ipred_interp_pred_ready`` depends on ``interp_ipred_pred_valid`` in the
same cycle. hv_mvp must send
exactly one motion record for every macroblock, in decoding order, intra
and concealed ones included. hv_ipred holds two motion records and sends
each in ``mb_rec_t.motion`` with the record of its macroblock. That
record waits for its motion record, and hv_ipred never waits for a motion
record before reconstructing. ``cmd_eng_clear`` drops the motion records
held. The bound checker asserts the block order,
24 taken blocks for every inter or copy-concealed macroblock and none for
the others, and one motion record for every record sent.

With ``constrained_intra_pred`` set, samples of inter macroblocks are not
available for intra prediction. The rule is applied per neighbouring
macroblock (A, B, C and D) from the kind in its record, and the unit
itself keeps the left neighbour's kind. Intra16x16 DC and chroma DC then
average the available side alone, or give 128 when neither side is
available. Concealed macroblocks are never available to intra prediction
of a decoded macroblock, whatever the flag.

The parameter ``INTER_EN`` (1 by default) enables the inter links. With
``INTER_EN`` at 0 the unit ignores ``interp_ipred_pred_valid`` and
``mvp_ipred_mot_valid``, holds both readies low, predicts inter
macroblocks as zero, conceals every concealed macroblock by DC and sends
a zero motion record. The top sets ``INTER_EN`` to 1 and connects the six
ports to hv_interp and hv_mvp.

The figures below are measured by ``make unit_ipred`` with no stalls on
any port. They give the interval between records of interior
macroblocks.

================================================================== ======
Macroblock                                                         Cycles
================================================================== ======
intra 4x4, every block predicted from the top right, chroma plane  91
bi-predicted 16x16 with all 24 blocks coded                        31
worst macroblock of the intra MBAFF pictures of the model clips    91
worst macroblock of the MPEG-2 streams without concealment         31
================================================================== ======

``make unit_ipred`` also runs JPEG pictures of every sampling, in which
about a third of the MCUs are concealed, and MPEG-2 pictures of
``MB_INTRA_DCT`` macroblocks. Most intra DCT records carry the
sampling's ``res_sent`` mask and the others a random one. Half of the
neighbour bundles of a JPEG picture claim a row above filled with random
samples, which must not change the result. The testbench computes the
expected samples from the table and the rules above, and fails unless
every sampling has had intra DCT MCUs and concealed MCUs both with and
without a left neighbour.

It then runs the MPEG-2 streams that ``make unit_itq`` uses (see MPEG-2
blocks), decoded by ``hv::mpeg2::Model``. Every macroblock is sent with
the model's residual blocks, ``res_sent``, ``kind`` and ``dct_field``,
and hv_interp's 24 blocks carry the model's prediction of every inter and
copy-concealed macroblock. Every sample and every neighbour record is
compared with the model's reconstruction, under random stalls on every
port, and half of the neighbour bundles claim a row above. The test fails
unless every MPEG-2 kind, concealment by copy, by DC from a left
neighbour and in column 0, and field DCT with only one of the two field
blocks of a column coded have been seen. The inter links are needed, so
the bench with ``INTER_EN`` at 0 runs no MPEG-2 stream.

MBAFF frames
~~~~~~~~~~~~

In MBAFF frames hv_ipred keeps the right columns of two pairs in frame
order, 32 luma rows and 16 chroma rows each. The left pair's column is
read by both macroblocks of the current pair. The current pair's column
is written as its macroblocks are reconstructed and replaces the left
one after the bottom macroblock. Row k of a macroblock is pair row k or
16 + k in a frame pair and pair row 2k or 2k + 1 in a field pair, for the
top and the bottom macroblock. Its left neighbour is the same pair row of
the left pair, so a frame macroblock beside a field pair takes alternate
rows from the two left macroblocks, and a field macroblock beside a frame
pair takes its upper half from the left top macroblock and its lower half
from the left bottom one.

The rows above and the above-left sample are taken from the pair records
as given under "MBAFF pairs" in the upper-row context. The bottom
macroblock of a frame pair takes the row above from the top macroblock's
last row, which hv_ipred still holds, and the above-left sample from row
15 of the left pair, whatever the structure of that pair.

With ``constrained_intra_pred`` set, a neighbouring row is available when
the macroblock that holds it is. The left side is decided in two halves,
rows 0 to 7 and 8 to 15 (chroma rows 0 to 3 and 4 to 7):

============== ============== ============================ ============================
Current pair   Left pair      Upper half                   Lower half
============== ============== ============================ ============================
frame or field same structure macroblock at the same place macroblock at the same place
frame          field          both left macroblocks        both left macroblocks
field          frame          left top                     left bottom
============== ============== ============================ ============================

A 4x4 or 8x8 block and a chroma DC block use the half that holds their
rows. Intra16x16 prediction and the 16x16 DC need both halves. The corner
sample of a block at the left edge (rows 3, 7 and 11) takes the
macroblock that holds that one row, which for a frame macroblock beside a
field pair is always the left bottom macroblock. The rows above take the
kind of their own macroblock, ``kind`` for pair row 31 and ``kind_prev``
for pair row 30.

These are the sample rules of the standard. ffmpeg differs in two cases
with mixed kinds in the left pair: it treats the corner of a frame
macroblock beside a field pair as unavailable unless both left
macroblocks are intra, and it decides the corner of the lower left 8x8
block of a field macroblock beside a frame pair by the left bottom
macroblock.

The unit test runs random MBAFF pictures against the unit's golden
model, which derives every neighbouring sample through table 6-4 of the
standard, and the MBAFF pictures of seven clips through hv_ipred,
with the residuals, kinds and modes of each macroblock and the pair
records above it taken from the reference model's decode
(``hv_model --mb-data``), and compares every sample and every record
written. The clips mix frame and field pairs, are 48 and 176 samples
wide, and two are coded with ``constrained_intra_pred``. A macroblock
beside a pair of the other structure with mixed kinds under
``constrained_intra_pred`` occurs only in the random pictures.

Loop filter
-----------

hv_dbf_filt filters one macroblock at a time in decoding order. The
record and the 24 pixel blocks of a macroblock wait in one of the two
banks of hv_dbf_in. When the filtered-row bundle of the macroblock has
arrived, the blocks are copied into the work area of hv_dbf_work, a
24 x 20 luma array and two 12 x 12 chroma arrays. Besides the macroblock
they hold 8 luma and 4 chroma rows above it and the four columns to its
left. The rows above come from the bundle, and the left columns are kept
from the previous macroblock. The filter parameters of each component and
edge side and the bS of every edge are derived while the blocks are
copied. The edges are then filtered in segments of four lines, vertical
edges before horizontal ones, and in each direction in the order luma
edge 0, Cb 0, Cr 0, luma 1, Cb 1, Cr 1, luma 2, luma 3. hv_dbf_edge
takes one segment per cycle. The schedule has 56 slots, because each
horizontal edge 0 has a slot for a second pass that only MBAFF frames
use (MBAFF frames below).

The bS of each pair of 4x4 blocks, or of each line on a left edge, is
derived in two stages by hv_dbf_bs, following clause 8.7.2.1:

========================================================= ===
Condition (first that holds)                              bS
========================================================= ===
intra side, vertical macroblock edge                      4
intra side, horizontal macroblock edge, frame macroblocks 4
intra side, any other edge                                3
non-zero coefficients in either 4x4 block                 2
one side a field and the other a frame macroblock         1
different references or number of vectors                 1
a vector component differing by the limit or more         1
otherwise                                                 0
========================================================= ===

The limit is 4 quarter samples, and 2 for the vertical component when
the q macroblock is a field macroblock. Chroma lines take the bS of the
luma lines at the same position, and I_PCM macroblocks filter with QP 0.

References are compared through ``ref_pic`` of ``mb_motion_t``, for
equality only and whichever list names them. ``ref_pic`` must therefore
have one value per reference picture of the picture being filtered. In
field pictures and in field macroblocks the references are fields, and
the two fields of one frame must carry different values. hv_mvp sends
the DPB index and the bottom bit of the field, and a frame reference
with the bottom bit clear. A frame reference and the top field of the
same buffer then look alike, which is harmless because they meet only
across a mixed edge, where the references are not compared.

Field picture filtering
~~~~~~~~~~~~~~~~~~~~~~~

A field picture (``structure`` ``PIC_TOP`` or ``PIC_BOTTOM``) is
filtered as a picture of ``height_mbs/2`` macroblock rows, so the
macroblock above is the one of the previous row of the same field, which
is what hv_nbr delivers. Every macroblock is filtered as a field
macroblock, either from the structure or from the ``field`` bit of its
record. This gives bS 3 instead of 4 on horizontal macroblock edges with
an intra side and the vertical vector limit of 2. bS 4 stays on vertical
macroblock edges. The bound checker asserts that every record of a field
picture has ``field`` set and that no record of a frame picture has.

MBAFF frames
~~~~~~~~~~~~

Records arrive in pair order, the top macroblock and then the bottom one,
with ``mb_x`` the pair column, ``mb_y`` twice the pair row plus
``bottom``, and ``field`` set for a field pair. Row ``y`` of a macroblock
is row ``16b + y`` of its pair for a frame macroblock and row ``2y + b``
for a field macroblock, where ``b`` is 1 for the bottom macroblock.

Each macroblock is filtered in the work area in its own rows, so the
edges inside it are filtered as in other pictures. hv_dbf_pair keeps the
rest of the pair in picture order: rows 24 to 31 and chroma rows 12 to 15
of the pair above (from the bundle of the top macroblock), the rows of the
pair filtered so far, and the four right columns of the pair to the left.
When a macroblock starts, the rows above and the left columns of its own
rows are copied from there into the work area, and when it ends, the
macroblock, its left columns and the rows above that its top edge changed
are copied back. The top macroblock is taken out of its bank when it
ends, and the bottom one when the pair goes to the writer.

The p macroblock of a line is the one that holds its p0 sample, and it
gives the QP and the 4x4 block for bS of that line.

===================================== ========================== ========
Edge                                  p rows                     Row step
===================================== ========================== ========
left edge                             the same picture rows      \-
top of a bottom frame MB              15 to 13 of the top MB     1
top of a top frame MB, frame above    31 to 29 of the pair above 1
top of a top frame MB, field above    30, 28, 26 for q rows 0,   2
                                      2, 4, then 31, 29, 27 for
                                      q rows 1, 3, 5
top of a top field MB                 30, 28, 26 of the pair     2
                                      above
top of a bottom field MB              31, 29, 27 of the pair     2
                                      above
===================================== ========================== ========

A top frame macroblock under a field pair therefore filters its top edge
twice, once per field, in the second-pass slots of the schedule, and the
p macroblock of each pass is the field macroblock of that parity. On a
left edge between a frame and a field pair the p macroblock changes from
line to line. Each line has its own bS, and the lines of a frame
macroblock are issued in segments of even and odd rows, so that the four
lines of a segment share the p macroblock and its parameter set. Chroma
line ``k`` of a frame macroblock takes the bS of luma line
``4(k/2) + k%2``, which has the same p macroblock, and chroma line ``k``
of a field macroblock takes luma line ``2k``. This follows ffmpeg and the
reference model. In the first pair row only a bottom frame macroblock
filters a top edge, and ``deblock_idc`` 2 compares the slice of the left
or upper pair.

The top edges need the kind, QP, non-zero flags and motion of the bottom
4x4 blocks of both macroblocks of the pair above. ``nbr_flt_up_t``
therefore carries ``above_top``, the record of the top macroblock of the
pair above, beside ``above``, the record of its bottom macroblock. hv_dbf
writes both records of a pair, top first, each with the rows 24 to 31
and chroma rows 12 to 15 of the pair, and hv_nbr keeps both.

hv_dbf_wr takes the pair with the 8 rows above it and writes it in
picture order into the field-separated tile and the NV12 image (Output
writer). The rows of a field macroblock therefore land in the field rows
of its pair.

JPEG pictures
~~~~~~~~~~~~~

A JPEG picture (``standard`` ``STD_JPEG``) is not filtered. hv_dbf_filt
copies each MCU into the work area and hands it to the writer as soon
as the copy ends, without the filter slots. It takes no filtered-row
bundle and writes no filtered-row record, so ``dbf_nbr_flt_up_ready``
and ``dbf_nbr_flt_wr_valid`` stay low for the whole picture, and the
bound checker asserts both. The slot of a restart interval is freed
after its last MCU as for every record. The writer reads only the
blocks that the sampling uses, so the others may hold any value.

MPEG-2 pictures
~~~~~~~~~~~~~~~

An MPEG-2 picture (``standard`` ``STD_MPEG2``) is not filtered either.
hv_dbf passes it to hv_dbf_filt with the standard of the configuration
replaced by ``STD_JPEG``, so each macroblock goes through the copy and
straight to the writer as a JPEG MCU does, without a filtered-row bundle
and without a filtered-row record. Nothing in the pass waits for hv_nbr.
Concealed macroblocks arrive already reconstructed from hv_ipred and pass
like the others. MPEG-2 records of a field picture have ``field`` clear,
so the bound checker asserts the field flag only in H.264 field pictures,
and it asserts that ``dbf_nbr_flt_up_ready`` and ``dbf_nbr_flt_wr_valid``
stay low in MPEG-2 pictures.

Verification
~~~~~~~~~~~~

``make unit_dbf`` checks the unit against its own reference filter
(``dbf_golden``) on random frame and field pictures, and against the
reference model on the pictures of the writer streams of
``field_clips.txt`` and of the MBAFF streams of ``field_clips.txt`` and
``mbaff_clips.txt``. The model decodes each stream, and every picture is
driven into the unit with its records and unfiltered samples. The
written output must equal the model's filtered picture, and the reference
filter must agree with the model. The testbench numbers the references
per picture, with the two fields of a frame apart. A separate bench checks
hv_dbf_bs against the MBAFF bS rule of ``dbf_golden`` with random blocks.
The run reports how many lines each field rule decides and how many lines
each MBAFF edge type has.

The figures below are measured by ``make unit_dbf`` with no stalls and
count from the picture start to ``dbf_cmd_pic_done``. The budget is 300
cycles per macroblock.

===================================== =========
Case                                  Cycles/MB
===================================== =========
tiled frame, 8 x 4                    89.6
NV12 and tiled frame, 8 x 4           95.7
NV12 and tiled top field, 8 x 8       95.5
NV12 and tiled MBAFF frame, 120 x 6   112.6
===================================== =========

In the steady state a frame or field macroblock takes 87 cycles. An MBAFF
pair waits at its end until the writer has taken the pair before it,
which takes the rest.

``make unit_dbf`` also runs the JPEG bench (``tb_dbf +jpeg``, or ``make
unit_dbf_jpeg`` alone). It drives JPEG pictures of every sampling with
random samples in all 24 blocks of every MCU, restart intervals, random
stalls and write latencies, random values in the fields that a JPEG
picture ignores, and an engine clear in mid-picture. The testbench builds
the expected raster image from the same samples by the MCU layout of the
records. Every byte of the planes must be written exactly once with its
sample and no other byte may be touched, and a filtered-row bundle taken
or record written fails the run. Each burst is classed by the row that
it writes, and a burst under 64 bytes that neither ends its row nor
meets a 4 KB boundary fails the run. The pictures include 600x40 gray, a
whole 1920x1080 4:2:2 picture, widths of 48 and 4096, heights of 1 and
2304, and sizes off the MCU grid in every sampling.

========================= ========== ===========================
JPEG, 256 x 64, no stalls Cycles/MCU Cycles per 256 luma samples
========================= ========== ===========================
gray                      27.4       109.7
4:2:0                     45.3       45.3
4:2:2                     30.6       61.2
4:4:4                     27.8       111.2
========================= ========== ===========================

Over all JPEG pictures of the run, 89,166 of the 96,004 bursts are 64
bytes or more (65.1 bytes on average), 5,473 are shorter at the end of a
row, 1,365 are parts of a burst split at a 4 KB boundary, and none is
shorter elsewhere.

The run over the streams also drives MPEG-2 pictures, on the instance
that decodes the H.264 pictures, with an H.264 picture and a JPEG
picture between them and an H.264 field picture after them. The random
pictures are progressive and interlaced frames and top and bottom fields
from 1 to 14 macroblocks wide, written tiled, in NV12 form with and
without the tiled copy, and with crop windows that need not start on a
column, and one of them is cut by an engine clear. Their records carry
the MPEG-2 kinds and quantiser_scale_code with ``field`` clear. The
expected output is the input itself, so a filtered sample, a byte
written twice or not at all, a write outside the buffers, a filtered-row
bundle taken or a filtered-row record written fails the run. The bench
reports how many samples the H.264 filter would have changed in each
picture with its QP raised by 20, which is above zero in 76 of the 135
pictures that complete. The pictures of the MPEG-2 streams of
``m2_unit_clips.txt`` (109 pictures, 10 of them fields) are decoded by
the MPEG-2 model and driven with its records and reconstructed samples,
and the output must equal the model's picture.

========================================= =========
MPEG-2, no stalls                         Cycles/MB
========================================= =========
tiled frame, 8 x 4                        33.4
NV12 and tiled frame, 8 x 4               61.8
NV12 and tiled top field, 8 x 8           61.9
========================================= =========

Output writer
-------------

hv_dbf_wr takes each macroblock from the loop filter as 20 luma rows and
12 chroma rows, which are the last four rows of the macroblock above and
the macroblock's own rows. The four left columns are replaced once the
left edge of the right neighbour has been filtered. Rows that the top
edge of the macroblock below can still change are not written with their
own macroblock, so every macroblock writes the final rows of the
macroblock above (luma rows 12 to 15, chroma rows 4 to 7) and its own
rows above them. The last macroblock row writes all its own rows.

Each of the four parts (luma above, own luma, chroma above, own chroma)
is sent to hv_dbf_out as one burst, or as two in the cases below, at one
beat per cycle. With NV12 output every row also goes to the gather buffer
of hv_dbf_nv12, which holds eight macroblock columns of 32 entries and
writes the crop window row by row for groups of up to four columns.

Field pictures
~~~~~~~~~~~~~~

A field picture (``structure`` ``PIC_TOP`` or ``PIC_BOTTOM``) has
``height_mbs`` of the frame and is decoded as ``height_mbs/2`` macroblock
rows. Field row ``i`` of macroblock (x, y) is frame row ``2(16y + i) + p``,
where ``p`` is 0 for a top field and 1 for a bottom field, so rows 0 to 7
belong to frame macroblock row ``2y`` and rows 8 to 15 to row ``2y + 1``.
In the field-separated tile both land in the slots of parity ``p`` (luma
slot ``8p + i mod 8``, chroma slot ``4p + i mod 4``), which are
contiguous. A part of a field picture is therefore split where it
crosses from one frame macroblock to the next, and each piece is one
burst into the slots of its parity. The slots of the other parity are
never written. The tile addresses advance by one macroblock per
macroblock and by one more frame macroblock row at the end of each field
row.

Frame pictures of an interlaced stream, MBAFF frames included, keep the
field-separated layout and write every part as two halves, the even rows
and then the odd rows.

====================== ============== ================ ================
Part                   Progressive    Interlaced frame Field picture
====================== ============== ================ ================
luma above             4              2 + 2            4 (row ``2y - 1``)
own luma               12             6 + 6            8 (row ``2y``) + 4 (row ``2y + 1``)
own luma, last row     16             8 + 8            8 + 8
chroma above           4              2 + 2            4 (row ``2y - 1``)
own chroma             4              2 + 2            4 (row ``2y``)
own chroma, last row   8              4 + 4            4 (row ``2y``) + 4 (row ``2y + 1``)
====================== ============== ================ ================

The table gives the beats of each burst, with the frame macroblock row
that a field picture writes. Luma beats are 16 samples of one row and
chroma beats 8 Cb/Cr pairs.

hv_dbf_nv12 writes field row ``r`` of a field picture to frame row
``2r + p`` of the NV12 image, and chroma row ``r`` to chroma row
``2r + p``. The crop window is applied to these frame rows, so a luma row
``Y`` of the window is written when ``CROP_Y + Y`` has the parity of the
field and a chroma row ``Y`` when ``CROP_Y/2 + Y`` has it. The row address
steps by twice the pitch. An odd ``CROP_Y``, which the descriptor check
rejects, would be handled the same way.

MBAFF pairs
~~~~~~~~~~~

An MBAFF frame is written a pair at a time. hv_dbf_wr takes 40 luma rows
and 20 chroma rows in picture order, which are rows 24 to 31 and chroma
rows 12 to 15 of the pair above and the 32 and 16 rows of the pair. The
pair's four right columns are replaced once the bottom macroblock of the
pair to its right has been filtered. Rows 24 to 31 of a pair can still be
changed by the top edges of the pair below, whichever its structure, so
every pair writes them for the pair above and holds back its own. The
pair is written as six parts, each as its even and then its odd rows:

===================== =============== =================================
Part                  Beats           Macroblock row and rows
===================== =============== =================================
luma above            4 + 4           ``2y - 1``, rows 8 to 15
own luma, top         8 + 8           ``2y``
own luma, bottom      4 + 4           ``2y + 1``, rows 0 to 7
chroma above          2 + 2           ``2y - 1``, rows 4 to 7
own chroma, top       4 + 4           ``2y``
own chroma, bottom    2 + 2           ``2y + 1``, rows 0 to 3
===================== =============== =================================

In the last pair row the bottom parts have all rows (8 + 8 and 4 + 4
beats). The filtered-row records of the top and then the bottom
macroblock are written beside the parts.

For NV12 output hv_dbf_nv12 takes a pair as one column of 60 entries (40
luma rows from row -8 and 20 chroma rows from row -4), so its gather
buffer holds four columns instead of eight. A group of pairs is closed
after two columns, because a group keeps its last column for the next
one when the crop window does not start on a column. The row bases start
8 luma rows above the window and advance by 32 luma and 16 chroma rows
per pair row.

MPEG-2 pictures
~~~~~~~~~~~~~~~

An MPEG-2 picture is written as an H.264 frame or field picture: tiled
into the target buffer when ``out_fmt`` is ``OUT_TILED`` or
``is_reference`` is set, field-separated in interlaced streams, a field
picture into the row slots of its parity, and in NV12 form inside the crop
window when ``out_fmt`` is ``OUT_NV12``. No edge changes a macroblock
after it leaves hv_dbf_filt, so hv_dbf_wr writes every macroblock as one
of the last macroblock row: all its own rows, no rows above, and without
waiting for a left-edge patch. Only the own luma and own chroma parts are
sent, with the beats of the last row in the table of field pictures
above (16 and 8, 8 + 8 and 4 + 4 in interlaced frames, 8 + 8 and 4 + 4
in field pictures). hv_dbf_nv12 receives each column with ``col_above``
low and ``col_last_row`` high, so it writes luma rows 0 to 15 and chroma
rows 0 to 7 of every column and nothing from above.

JPEG pictures
~~~~~~~~~~~~~

A JPEG picture is written in raster form only, to ``out_luma`` and
``out_chroma``, whatever ``out_fmt`` and ``is_reference`` hold, and
``target`` is not used. Nothing changes an MCU after it leaves the
filter, so each MCU writes its own rows at once, from row 0 of its MCU
row. A gather column is 16 luma samples wide. It holds one MCU of 4:2:0
or 4:2:2, or two MCUs of gray or 4:4:4, the even MCU in the left half of
each luma entry.

=========== ======= ============= ============== =======================
Sampling    MCUs    Luma entries  Chroma entries Bytes per row of a full
            per                                  group, luma and chroma
            column
=========== ======= ============= ============== =======================
gray        2       8             none           64
4:2:0       1       16            8              64 and 64
4:2:2       1       8             8              64 and 64
4:4:4       2       8             16             64 and 128
=========== ======= ============= ============== =======================

Chroma entries follow the luma entries. A 4:4:4 chroma row takes two
entries, the 8 Cb/Cr pairs of the even MCU and then those of the odd
one, so its row is twice as many beats as the luma row. An even MCU at
the right edge completes its column alone, and the half of the column
that it leaves unwritten lies outside the crop window, where the
strobes are low.

Columns are grouped by four and at the row end as for H.264, and each
row of a group is one burst. Every burst is therefore at least 64 bytes
except the last one of a row and the two parts of a burst that hv_dbf_out
splits at a 4 KB boundary. The crop window starts at (0, 0). Its right
and bottom edges are applied as in NV12 output, with ``CROP_HEIGHT``
chroma rows for 4:2:2 and 4:4:4, ``ceil(CROP_HEIGHT/2)`` for 4:2:0, and
``2*CROP_WIDTH`` chroma bytes per row for 4:4:4. A gray picture writes
no chroma. The row bases start at the output addresses and advance by 16
luma rows per MCU row for 4:2:0, 8 otherwise, and by 8 chroma rows.

Write queue
~~~~~~~~~~~

hv_dbf_out merges the tile and NV12 beats into one write client. A
request enters its queue with the last beat of its burst, so the whole
burst is stored first. The data queue holds 28 beats and is kept in
flops.

Memory clients
--------------

Every client of hv_mif sees a 128-bit bus in both builds. Client ports
are, for reads, ``<c>_mif_rd_req_valid``, ``mif_<c>_rd_req_ready`` and
``mem_req_t``, then ``mif_<c>_rd_rsp_valid`` with ``mem_rdata_t``; for
writes, ``<c>_mif_wr_req_valid``, ``mif_<c>_wr_req_ready`` and
``mem_req_t``, ``<c>_mif_wr_data_valid``, ``mif_<c>_wr_data_ready`` and
``mem_wdata_t``, and ``mif_<c>_wr_rsp_valid`` with
``mif_<c>_wr_rsp_error``. Read and write responses have no ready.

A request is at most 16 beats (``len`` is beats minus one), starts on a
16-byte boundary and never crosses a 4 KB boundary. A read client raises
a request only when it can take every beat of the burst in consecutive
cycles. A write client raises a request only with the whole burst ready,
and from the request's acceptance keeps ``wr_data_valid`` high until the
last beat has been taken. Write data may be offered before the request
is accepted. hv_mif counts the beats itself and ignores the client's
``last`` bit. Responses of one client return in request order. While
``cmd_mif_drain`` is high a client may withdraw a request that hv_mif has
not accepted, together with write data offered for it, because the
engine clear that follows drops it anyway. hv_mif takes a new
``cmd_fence_cfg`` one cycle after it changes, and hv_cmd changes it only
at a picture start, when no write of the block is in flight.

========= ===== ========= ============================================
Client    Dir.  Priority  Traffic
========= ===== ========= ============================================
hv_cmd    read  low       ring, descriptors, slice lists, tables
hv_bsf    read  high      slice data
hv_nbr    read  low       row scratch
hv_nbr    read  low       co-located motion
hv_mcf    read  high      reference cache fills (with inter prediction)
hv_nbr    write high      row scratch
hv_nbr    write low       motion store
hv_dbf    write low       tiled and raster output
========= ===== ========= ============================================

hv_mif reports every read or write response other than OKAY to hv_cmd
(``mif_cmd_rd_error`` per client, ``mif_cmd_wr_error``), every suppressed
write burst (``mif_cmd_fence_error``), and ``mif_cmd_idle`` when no
transaction is outstanding and no burst is partly sent. While
``cmd_mif_drain`` is high it accepts no new client request.

CABAC
-----

hv_cabac decodes the slice data of CABAC I, P and B slices. It is made of an arithmetic decoding engine
(``hv_cabac_engine``), a bit buffer in front of hv_bsf
(``hv_cabac_bits``), the context memory (``hv_cabac_ctx``), a residual
block decoder (``hv_cabac_res``), a motion syntax decoder
(``hv_cabac_inter``) and the macroblock syntax machine (``hv_cabac_mb``).
The motion syntax decoder binarises mb_type and sub_mb_type in
``hv_cabac_inter_type``, which takes their partitions and lists from the
package ``hv_mb_type_pkg`` shared with hv_vld. The syntax machine
selects the context of each of its bins in ``hv_cabac_mb_ctx``, schedules and sends the residual blocks
through ``hv_cabac_blk`` and assembles its record in ``hv_cabac_rec``. hv_cabac
delivers its own macroblock record (``cabac_mb_t``) and takes its upper
neighbours from its client. MBAFF frames are decoded as described for the
parse stage, with the ``field`` bit of ``cabac_mb_t`` carrying each pair's
flag. It is placed in the parse stage beside
the CAVLC macroblock layer.

Engine
~~~~~~

The engine decodes one bin per cycle. It holds ``codIRange``,
``codIOffset`` and the bin in flight, which is a request (``bin_req_t``)
of one of the kinds below together with its context, already looked up.

=================== =========================================================
Kind                Work
=================== =========================================================
``BIN_DECISION``    DecodeDecision with the named context
``BIN_BYPASS``      DecodeBypass
``BIN_TERMINATE``   DecodeTerminate
``BIN_INIT``        initialisation of the engine, 9 bits read
``BIN_ALIGN``       skip to a byte boundary, the bin is 1 when a skipped bit is 1
``BIN_ALIGN_ONES``  skip to a byte boundary, the bin is 1 when a skipped bit is 0
``BIN_RAW8``        read 8 bits, returned on ``raw``
``BIN_NONE``        nothing in flight
=================== =========================================================

A client drives the engine with ``next_req[1:0]``, the request of the next
bin for each value of the bin decoded in the current cycle. Each cycle the
engine reads the contexts of both requests, looks up their rangeTabLPS rows
and successor states, and the decoded bin selects one of them. A client
therefore keeps its state for the bin in flight and computes both possible
successors of that state every cycle. ``step`` is high when the engine moves
on (a bin decoded or nothing in flight), and the client advances only with
it. When a candidate names the context that the current bin writes back,
the updated state is forwarded. ``codIRange`` minus rLPS is formed for all
four values of ``qCodIRangeIdx`` and compared with ``codIOffset`` in
parallel, and renormalisation shifts by the table's count for an LPS and
by at most one for an MPS.

The residual decoder, the motion decoder and the syntax machine share the
engine. The residual and motion decoders each own it from a job's first
bin to its last, and the syntax machine issues no bin meanwhile. Inside a
coefficient block (significance map, coeff_abs_level_minus1 and signs) one
bin is decoded every cycle as long as the bit buffer holds at least 9
bits. A block costs
two further cycles for its hand-over, and a decoded block is then sent in
one cycle per 4x4 block.

Bit buffer
~~~~~~~~~~

The buffer holds 64 bits. It consumes whole words of 32 bits from hv_bsf
while it holds at most 32, or the remaining bits when
``bits_left_exact`` gives fewer, so hv_bsf's consume loop is not in the
bin loop. The engine uses at most 9 bits a cycle and waits while fewer are
held, unless the data has ended. Past the end the buffer reads as zeros and
a bit used there sets ``overrun``.

After end_of_slice_flag equal to 1 the buffer checks the rest of the NAL
unit. The last bit the engine read must be 1 (the rbsp_stop_one_bit), the
remaining bits of its byte are not checked, and every later bit must be
zero, which accepts cabac_zero_words. The check consumes 32 bits a cycle.

Contexts
~~~~~~~~

The 460 contexts of 4:2:0 coding (ctxIdx 0 to 459, frame and field
significance tables included) are flops of 7 bits (``pStateIdx`` and
``valMPS``). At a slice start they are initialised from SliceQPY and
cabac_init_idc (or the I table) eight at a time from the constant m,n
tables in ``hv_cabac_tbl_pkg``, which ``scripts/gen_cabac_tables.py``
generates. A slice start takes 60 cycles.

Syntax machine
~~~~~~~~~~~~~~

The syntax machine decodes cabac_alignment_one_bit, the engine
initialisation and then, per macroblock, mb_skip_flag in P and B slices,
mb_type, transform_size_8x8_flag, prev_intra4x4_pred_mode_flag and
rem_intra4x4_pred_mode (or the 8x8 forms), intra_chroma_pred_mode,
coded_block_pattern, mb_qp_delta, the residual blocks in syntax order and
end_of_slice_flag. A skipped macroblock goes from mb_skip_flag straight to
end_of_slice_flag. An I_PCM macroblock is read through the same engine
with ``BIN_ALIGN`` and 384 (256 in monochrome) ``BIN_RAW8`` bins, and the
engine is initialised again after the samples. The ctxIdxInc of each
element follows clause 9.3.3.1.1 of ITU-T H.264. The left neighbour is the
previous macroblock's own state, and the upper one comes from the
``nbr_syn_t`` record of the macroblock above.

In P and B slices the mb_type prefix is decoded first. An I type then
goes on with the suffix of the I binarisation, using ctxIdx 17 to 20 in P
slices and 32 to 35 in B slices with no ctxIdxInc. For a P or B type the
syntax machine hands the type to the motion decoder and continues with
coded_block_pattern once the motion decoder is done. The
transform_size_8x8_flag of an inter macroblock follows coded_block_pattern.
It is decoded when the luma pattern is non-zero, ``transform_8x8_mode`` is
set and no sub-macroblock is smaller than 8x8, where B_Direct_16x16 and a
direct sub-macroblock count as smaller unless ``direct_8x8_inference`` is
set. For coded_block_flag a missing neighbour counts as coded only when
the current macroblock is intra, and a skipped neighbour counts as not
coded.

Motion decoder
~~~~~~~~~~~~~~

``hv_cabac_inter`` decodes sub_mb_type, ref_idx and mvd and fills
``mb_inter_syn_t`` exactly as hv_vld does (see the inter syntax of the
parse stage). The elements follow the syntax order: the four sub_mb_type,
ref_idx per 8x8 partition for list 0 and then list 1, then mvd per
partition for list 0 and then list 1 with the x component first. ref_idx
is decoded only for a list with more than one active entry. Every value
is written over all 8x8 blocks (ref_idx) or 4x4 blocks (mvd) of its
partition as soon as it is decoded, so that later partitions find their
neighbours inside the macroblock.

The ctxIdxInc of ref_idx is condTermFlagA + 2 * condTermFlagB, where a
neighbouring 8x8 block contributes when it uses the list with a ref_idx
above 0 and is neither skipped, intra nor direct. In an MBAFF frame a
field neighbour of a frame macroblock contributes only with a ref_idx
above 1, which the neighbour records carry as ``ref_gt1``. The
ctxIdxInc of the first mvd bin is 0, 1 or 2 as the sum of the absolute
mvd components of neighbours A and B is below 3, from 3 to 32, or above
32. The sum is taken
from the saturated ``abs_mvd`` fields, which gives the same result. mvd is
binarised as UEG3 with a truncated unary prefix of 9 bins, and the
Exp-Golomb suffix and the sign are bypass bins.

Each ref_idx and each mvd component spends one cycle without a bin before
its first bin, in which its ctxIdxInc is formed from registers only. The
next pending element is kept in a register that follows the element
masks a cycle late, so a macroblock spends two more cycles before its
first element. The hand-over to and from the syntax machine costs two
cycles. The field scaling of absMvdComp in MBAFF frames is applied to
the neighbour's saturated value.

The unit testbench measures the following on libx264 clips with memory
and consumers that never stall. A slice counts from its start to its
last record, so the context initialisation is included.

======================= ======== ===================== ===================
Clip                    Slices   Cycles per macroblock Bins per macroblock
======================= ======== ===================== ===================
``cabac_p176_refs16``   P        105                   86
``cabac_b176_bf3``      P        159                   133
``cabac_b176_bf3``      B        89                    72
``cabac_pb_idc2_noise`` P        1,797                 1,712
``cabac_pb_idc2_noise`` B        1,663                 1,588
======================= ======== ===================== ===================

Interface
~~~~~~~~~

=========================== ====== =================================================
Port                        Dir.   Use
=========================== ====== =================================================
``slice_valid``, ``_ready`` in/out start of a slice with ``cabac_slice_t``
``slice_abort``             in     ends the slice at once, for example at the
                                   picture's last macroblock
``slice_done``              out    pulse after end_of_slice_flag equal to 1 and
                                   the check of the rest of the NAL unit
``slice_clean``             out    with ``slice_done``, the rest of the NAL unit
                                   was as required
``slice_error``             out    pulse on a syntax error, the slice is over
``bsf_cabac_view*``,        in/out view and consume of hv_bsf
``cabac_bsf_consume*``
``mb_valid``, ``_ready``    in/out next macroblock with ``cabac_nbr_t`` (upper
                                   record, availability of the upper, left and
                                   previous macroblock)
``cabac_coef_valid``,       out/in ``coef_blk_t`` blocks of the macroblock, in the
``coef_cabac_ready``               order and layout of hv_vld
``cabac_mb_valid``,         out/in ``cabac_mb_t`` after the last block
``mb_cabac_ready``
=========================== ====== =================================================

The client starts hv_bsf at the slice entry's data address and bit offset
together with ``slice_valid``. Only coded blocks are sent, an 8x8 block as
four 4x4 blocks. I_PCM samples are sent as levels in blocks 0 to 15 and 19
to 26. ``cabac_mb_t`` carries the syntax of the macroblock as decoded (the
prediction mode flags and remainders, not the derived modes), QPY after
mb_qp_delta, the masks of sent blocks and of coded_block_flag by block
index, end_of_slice_flag, the motion syntax in ``inter`` and the
``nbr_cabac_t`` fields that the client writes into the macroblock's
upper-row record. A skipped macroblock is a record of kind ``MB_P_SKIP``
or ``MB_B_SKIP`` with a CBP of zero, no blocks, the running QPY and
``partition`` 3. An intra macroblock leaves ``inter`` zero. The ``field``
bit of the record is the pair's mb_field_decoding_flag in an MBAFF frame
and 0 otherwise.

The slice parameters (``cabac_slice_t``) are taken with ``slice_valid``.

========================== ===================================================
Field                      Content
========================== ===================================================
``slice_type``             I, P or B
``cabac_init_idc``         table of the context initialisation in P and B
                           slices
``slice_qp``               SliceQPY
``transform_8x8_mode``     transform_8x8_mode_flag of the picture
``mono``                   4:0:0 picture, no chroma syntax
``field``                  field picture, selects the field significance
                           contexts and scans
``mbaff``                  MBAFF frame, decoded in macroblock pairs
``num_ref_minus1[list]``   num_ref_idx_active_minus1 of lists 0 and 1
``direct_8x8_inference``   direct_8x8_inference_flag of the sequence
========================== ===================================================

Upper-row fields
~~~~~~~~~~~~~~~~

The ``cabac`` field of ``nbr_syn_t`` holds two ``nbr_cabac_t`` records,
``own`` for the macroblock and ``pair_top`` for the top macroblock of an
MBAFF pair, written by the bottom one.

======================= ======= ================================================
Field                   Bits    Content
======================= ======= ================================================
``skip``                1       P_Skip or B_Skip
``direct_16x16``        1       B_Skip or B_Direct_16x16
``chroma_pred_nz``      1       intra other than I_PCM with a chroma mode other
                                than DC
``luma_dc_cbf``         1       coded_block_flag of the Intra16x16 DC block
``chroma_dc_cbf``       2       coded_block_flag of the Cb and Cr DC blocks
``luma_cbf``            4       coded_block_flag of the bottom 4x4 blocks, left
                                to right, the CBP bit for 8x8 blocks
``cb_ac_cbf``,          2 + 2   coded_block_flag of the bottom chroma AC blocks
``cr_ac_cbf``
``ref_gt0``             2 x 2   ref_idx above 0 per list and bottom 8x8 block
``ref_gt1``             2 x 2   ref_idx above 1 per list and bottom 8x8 block
``abs_mvd``             112     absolute mvd per list, bottom 4x4 column and
                                component, saturated at 127
======================= ======= ================================================

I_PCM sets every coded_block_flag field. ``ref_gt0`` and ``ref_gt1`` are
0 for an unused list, a direct 8x8 block and every intra or skipped
macroblock, and ``abs_mvd`` is 0 for intra and skipped macroblocks. Only the sum of two
``abs_mvd`` values is compared (against 3 and 32), but the field holds
values up to 127 because an MBAFF field macroblock halves the vertical
value of a frame neighbour, and a value of 66 must still count as above
32 after halving.

Errors
~~~~~~

A slice ends with ``slice_error`` on a cabac_alignment_one_bit of 0, a
pcm_alignment_zero_bit of 1, an mb_qp_delta outside -26 to 25, a
coeff_abs_level_minus1 whose Exp-Golomb suffix has more than 14 leading
ones, a ref_idx above ``num_ref_minus1`` of its list, an mvd outside
-32768 to 32767 (an mvd suffix with more than 11 leading ones is rejected
at once), a read past the end of the NAL unit, or a macroblock that takes
more than ``PARSE_MB_CYCLE_LIMIT_CABAC`` (16,384) cycles. hv_cabac does
not hold the reference tables, so a ref_idx that names an entry that is
not valid is detected by the parse stage (below).

Parse stage
~~~~~~~~~~~

hv_vld samples ``cabac`` of ``cmd_pic_cfg`` at ``cmd_pic_start``, and
``hv_vld_cabac`` then drives the picture in place of the CAVLC macroblock
layer (``hv_vld_mb``). The slice sequencing, concealment, coefficient store,
neighbour context and output stage are shared, so hv_itq, hv_nbr and the
stages after them receive the same records in both cases.

The slice header is parsed by hv_cmd as for CAVLC, and the slice entry's
data address and bit offset point at cabac_alignment_one_bit, which
hv_cabac reads itself. The start of hv_bsf for a slice is held until
hv_cabac is idle, because its bit buffer checks the end of the previous
slice's data through the same view. hv_cabac then takes the slice
(slice type, cabac_init_idc, SliceQPY, ``transform_8x8_mode``, the active
reference counts and ``direct_8x8_inference``) in the cycle hv_bsf takes
its start.

For each macroblock hv_vld_cabac waits for a free coefficient bank and the
upper-row bundle, and hands hv_cabac the upper record with the
availability of the upper, left and previous macroblock. The bundle is
offered one cycle after it arrives, from a register, because the take of
hv_cabac reaches its bin loop. The blocks of the
macroblock are written straight into the coefficient bank, one per cycle,
because hv_cabac sends them in the layout of the store. The record is taken
in the cycle it is offered and converted as follows:

=========================== ===============================================
``mb_syn_t`` field          Source
=========================== ===============================================
kind, 8x8 transform, CBP,   the ``cabac_mb_t`` fields of the same name
Intra16x16 and chroma mode,
QPY, sent blocks
``intra_modes``             prediction flags and remainders, derived by the
                            neighbour context of hv_vld one group of four
                            blocks per cycle (one cycle for I_NxN with 8x8
                            transform)
non-zero flags              coded_block_flag by block index, with the rules
                            of the CAVLC path for I_PCM, Intra16x16 and 8x8
                            blocks
=========================== ===============================================

The upper-row record takes the ``nbr_cabac_t`` fields of ``cabac_mb_t`` as
``cabac.own`` and the CAVLC coefficient totals as zero.

The two consumes of hv_bsf are merged by an OR, because the idle side
consumes nothing, and hv_cabac sees the view only in CABAC pictures. This
keeps the CAVLC window loop free of a select.

A CABAC picture ends its slices and reports errors as follows:

* end_of_slice_flag equal to 1 ends the slice once hv_cabac has checked the
  rest of the NAL unit. Data other than zero bytes after the stop bit marks
  the picture concealed, but keeps the slice's macroblocks.
* end_of_slice_flag equal to 0 at the picture's last macroblock marks the
  picture concealed, and the slice is aborted.
* A ``slice_error`` of hv_cabac, or an intra prediction mode, Intra16x16
  mode or chroma mode that needs an unavailable neighbour, is a syntax
  error of the current macroblock. The rest of the slice is concealed as in
  CAVLC.

In P and B slices the record's ``inter`` field becomes ``mb_syn_t.inter``
unchanged, and skipped macroblocks arrive as records of kind MB_P_SKIP or
MB_B_SKIP. hv_cabac rejects a ref_idx at or above the active count and an
mvd outside [-32768, 32767] itself. hv_vld_cabac then rejects a reference
index in use whose list entry is not valid in the slot's table, as
hv_vld_inter does for CAVLC. The lists in use follow from ``partition`` and
``sub_type`` as described under vector prediction, and direct and skipped
blocks are not checked. With ``cfg_vld_inter_enable`` low, P and B slices
of CABAC pictures are concealed as in CAVLC.

The figures below are the mean cycles per macroblock that the top-level
testbench prints for the tests of ``dv/tests/top_tests.txt`` in the full
build, with the inter path placed. They include the start and end of each picture, which dominate in
small pictures, and the context initialisation of every slice.

======================== ============== ======================
Test                     Bytes per MB   Cycles per macroblock
======================== ============== ======================
cabac_i48_q26            104            966
cabac_w4096_slice1mb     24             189
cabac_hd720_q16_rate     150            1,672
cabac_i64_i8x8           212            2,320
cabac_i64_q1_noise       583            9,881
cabac_p_qcif             16             203
cabac_pb_pyramid         12             179
======================== ============== ======================

JPEG entropy decoding
---------------------

``hv_vld_jpeg`` decodes the Huffman-coded 8x8 blocks of a baseline JPEG
scan (ITU-T T.81 clause F.2.2). It takes one block command at a time,
reads the bits through a generic peek and consume port and sends the 64
levels of each block in natural order. The MCU and restart sequencing,
the marker search and the removal of 0xFF00 stuffing are left to the rest
of the parse stage and to hv_bsf. In hv_vld the decoder is placed in the
MCU sequencer ``hv_vld_mcu`` (see JPEG MCU sequencing below).

Ports
~~~~~

====================== ===== ==================== =============================================
Port                   Dir.  Type                 Content
====================== ===== ==================== =============================================
``clear``              in    logic                drop the command, block and output held
``cmd_tbl_wr_valid``   in    logic                table-write word offered
``cmd_tbl_wr``         in    ``tbl_wr_t``         taken when ``table_id`` is ``TBL_HUFF``
``tbl_busy``           out   logic                canonical codes being built
``cmd_valid``          in    logic                block command offered
``cmd_ready``          out   logic                block command taken
``cmd``                in    ``jpeg_blk_cmd_t``   block command
``peek_valid``         in    logic                ``peek_bits`` holds the next 32 bits
``peek_bits``          in    32 bits              upcoming bits, MSB first
``peek_past_end``      in    logic                a consumed bit lies past the end of the data
``consume_valid``      out   logic                ``consume_bits`` bits are used in this cycle
``consume_bits``       out   6 bits               1 to 27
``blk_valid``          out   logic                block offered
``blk_ready``          in    logic                block taken
``blk``                out   ``jpeg_blk_t``       levels and errors of one block
``idle``               out   logic                no command, block or output held
====================== ===== ==================== =============================================

The types are in ``hv_vld_jpeg_pkg``.

========================= ====== =================================================
Field                     Bits   Content
========================= ====== =================================================
``cmd.pred_reset``        1      set the three DC predictors to 0 before this block
``cmd.component``         2      scan component, which selects the DC predictor
``cmd.kind``              3      block number inside the MCU, returned with the block
``cmd.dc_table``          1      DC table (Td)
``cmd.ac_table``          1      AC table (Ta)
``blk.levels``            64x16  levels in natural order, index ``8*row + column``
``blk.component``         2      from the command
``blk.kind``              3      from the command
``blk.code_error``        1      no code matched, or a magnitude category out of range
``blk.index_error``       1      a run passed coefficient 63
``blk.past_end``          1      ``peek_past_end`` was high at a write of the block
========================= ====== =================================================

The parse stage sets ``pred_reset`` on the first block of the picture and
on the first block after every RSTn marker. A DC level is the predictor of
its component plus the decoded difference, kept to 16 bits.

Tables
~~~~~~

The tables arrive on the table-write bus as the 2048-byte Huffman table of
the descriptor. ``addr`` is the word address in that table, so bits 8:7
select DC table 0, DC table 1, AC table 0 or AC table 1 and bits 6:0 the
word inside the 512-byte table. Byte ``4a + i`` of the table is in bits
``8i+7:8i`` of word ``a``. Words 0 to 3 hold the 16 BITS counts, words 4
to 7 the symbols of a DC table and words 4 to 67 those of an AC table.
Other words are ignored, so the whole table or only the words in use may
be written. A DC table can hold up to 16 symbols, which covers the 12
categories of baseline data, and an AC table up to 256.

A write to a BITS word marks its table, and a builder then walks the 16
code lengths of each marked table, one length per cycle, following the
code generation of ITU-T T.81 clause C.2. For every length ``l`` it keeps
whether codes of that length exist, MAXCODE(l) and the difference
VALPTR(l) minus MINCODE(l) modulo 256, so that the symbol index of a code
is one 8-bit addition. A length whose codes overflow ``l`` bits, or whose
symbols would pass the 256th, has no codes, and neither has any longer
length. ``tbl_busy`` is high from the write until the last marked table is
built (17 cycles per table), and no block starts while it is high. Tables
must not be written while a block is being decoded. The DC symbols and
BITS counts are flops, and the AC symbols are a 128 x 32 ``hv_ram_1r1w``
(4,096 bits in flops), four symbols to a word.

Bit input
~~~~~~~~~

``peek_bits`` shows the 32 bits that follow the last consumed bit. In a
cycle with ``consume_valid`` the source drops ``consume_bits`` bits, and
the next bits may appear in any later cycle with ``peek_valid``. Once
``peek_valid`` is high it must stay high with the same bits until a
consume, because the code found in a length cycle is used in the next
cycle. The peek must not run across an RSTn marker. The parse stage waits
for ``idle`` after the last block of an interval, skips the padding bits
and the marker and then sends the next command with ``pred_reset``.

Symbol loop
~~~~~~~~~~~

Every block starts with a length cycle. All 16 code lengths of the DC
table are compared with the leading bits of the peek at once, the
shortest length whose code is at most MAXCODE gives the length and the
symbol index, and the index reads the symbol store. The symbol cycles
that follow decode one symbol each: the symbol gives the magnitude
category ``s`` and run ``r``, the unit consumes the code length plus
``s``, applies EXTEND (ITU-T T.81 clause F.2.2.1) to the magnitude bits
and places the level at the natural position of zig-zag index ``K + r``.
In the same cycle the next AC code is decoded behind the current symbol
for all twelve values of ``s`` in parallel (a bank of 16 length
comparators for each), and the symbol's own ``s`` selects one result,
which becomes the length and index of the next symbol cycle. The consume
count therefore comes from registers and the symbol store, and the peek
feeds only registers and the symbol store address.

A chained result is used only when its code lies within the 32 peeked
bits. Otherwise the next symbol gets a length cycle of its own. A block ends with EOB, with a level at
index 63 or with an error. The levels are collected in an accumulator and
moved to the output register when it is free, and the next block starts
one cycle after the last write of the previous one, so an output held by
``blk_ready`` stops the decoder only when a second block is complete.

Errors
~~~~~~

An error ends the block, which is sent with its flag set and the levels
decoded before the error.

=================== ============================================================================
Flag                Condition
=================== ============================================================================
``code_error``      no code of 1 to 16 bits matches, a DC code's symbol index is 16 or more, a DC
                    category above 11 or an AC category above 10
``index_error``     ``K + r`` above 63 for a level, or ``K + 16`` above 63 for ZRL
=================== ============================================================================

A code error consumes nothing of the failing code, and an index error
consumes the failing symbol with its magnitude bits. A symbol cycle with
``peek_past_end`` high consumes nothing and ends the block. A block with
any of the three flags set is the last one that starts: the next block
waits for ``clear``, so the bit offset stays where the error was found
and the parse stage searches for the next RSTn marker from there.
``clear`` also empties the command queue, the accumulator and the output
register, but keeps the tables and the DC predictors.

Verification and results
~~~~~~~~~~~~~~~~~~~~~~~~

``make unit_jpeg`` encodes the pictures of
``dv/tests/cases/jpeg_unit_pictures.txt`` at test time with ffmpeg's
mjpeg encoder (4:2:0, 4:2:2 and 4:4:4, default and optimal tables) and
with cjpeg (gray, every sampling, default and optimised tables, restart
intervals of 1 to 5 MCUs and one MCU row, quality up to 100). It fails
when either tool is missing. The testbench removes the stuffing and
splits the scan at the RSTn markers, loads the tables and feeds every
block command. Each block is compared with the reference model in
``dv/model/hv_jpeg.cpp``, which parses the markers and decodes the scan
with the procedures of ITU-T T.81 clauses C.2 and F.2.2, and the bits
consumed in each interval must equal the model's.

Every picture runs under four traffic patterns (no stalls, and peek
stalls after up to 70 % of the consumes with output ready 20 % to 90 % of
the cycles, with whole or partial table writes), once with a reset in mid
picture followed by the picture again, and three times with damaged data:
eight bytes of ones (which must give an invalid code) and random bit
flips. A damaged run that ends in an error is followed by one cycle of
``clear``, after which the unit must be idle and take a command. Synthetic scans of random blocks coded with the default tables
reach categories 11 and 10, 16-bit codes, ZRL, a level at index 63 with
no EOB and, in every second scan, a run past index 63. The generator's
own levels are compared with the model's as well. ``hv_vld_jpeg_chk`` is
bound in every run.

=================================================================== ================
Result of ``make unit_jpeg``, seed 1                                Value
=================================================================== ================
pictures, restart markers                                           13, 33
blocks compared with the model                                      27,599
symbols per cycle over the pictures without stalls                  0.867
cycles per block over the pictures without stalls                   16.02
=================================================================== ================

Inside a block one symbol is decoded per cycle. The rate over whole
pictures is lower because every block has its length cycle and one cycle
between blocks, and a chained code that does not lie within the peek
costs a further length cycle.

JPEG MCU sequencing
-------------------

hv_vld samples the standard of ``cmd_pic_cfg`` at ``cmd_pic_start``. In a
JPEG picture the MCU sequencer ``hv_vld_mcu`` drives the parse stage in
place of the H.264 slice sequencer, which does not see the start of such a
picture, so the CAVLC and CABAC layers stay idle. The stage outputs to
hv_cmd, hv_bsf and hv_itq are selected by the standard, and the consumes of
the decoders are merged by an OR as in H.264. A JPEG picture writes
no upper-row record, and every upper-row bundle offered during it is
taken and ignored.

================================ ===== ==================== ===========================================
Port of hv_vld                   Dir.  Type                 Content
================================ ===== ==================== ===========================================
``cmd_tbl_wr_valid``             in    logic                table-write word, passed to hv_vld_jpeg
``cmd_tbl_wr``                   in    ``tbl_wr_t``         the ``TBL_HUFF`` words are taken
``vld_bsf_search_valid``         out   logic                marker search request
``vld_bsf_search``               out   ``bsf_search_t``     ``BSF_FIND_JPEG``, resume after the marker
``bsf_vld_found_valid``          in    logic                search result
``bsf_vld_found``                in    ``bsf_found_t``      marker found and its code
================================ ===== ==================== ===========================================

The sequencer takes the picture's single slice entry and starts hv_bsf in
``BSF_MODE_JPEG`` at its data address and bit offset, with its end
address. It then commands the blocks of each MCU in the order of ITU-T
T.81 clause A.2.3, and the component of a block selects its bits of
``jpeg.dc_table`` and ``jpeg.ac_table``:

=========== ======================= ======
Sampling    Blocks of an MCU        Kinds
=========== ======================= ======
gray        Y                       0
4:2:0       Y0, Y1, Y2, Y3, Cb, Cr  0 to 5
4:2:2       Y0, Y1, Cb, Cr          0 to 3
4:4:4       Y, Cb, Cr               0 to 2
=========== ======================= ======

Commands run ahead of the decoded blocks by the queue of hv_vld_jpeg, but
never past the last MCU of a restart interval or of the picture. The
first command of the picture and of every interval has ``pred_reset``.

The blocks enter ``hv_vld_mcu_out``, which splits each one into its 4x4
quadrants in the layout of JPEG MCUs, one quadrant per cycle, and skips
quadrants 1 to 3 when they hold only zeros. The quadrants wait in a FIFO
of 32 entries, which holds the 24 quadrants of the largest MCU. Once the
last block of an MCU has been split, its record enters a FIFO of four
records with the count of its quadrants and its ``coef_sent`` mask. The splitter waits while a record is offered, so
every quadrant is counted with its own MCU. The sender passes the
record's quadrants to ``vld_itq_coef`` and then the record to
``vld_itq_mb``.

=================================== =================================================
``mb_syn_t`` field                  Value
=================================== =================================================
``kind``                            ``MB_INTRA_DCT``, or ``MB_CONCEAL``
``mb_x``, ``mb_y``                  MCU column and row
``slot``                            the slot of the slice entry
``slice_num``                       restart interval number modulo 2\ :sup:`17`
``first_in_slice``                  set for MCU 0
``last_in_slice``, ``last_in_pic``  set for the last MCU of the picture
``coef_sent``                       the quadrants sent, zero for ``MB_CONCEAL``
=================================== =================================================

The other fields are zero. The whole picture is one slice entry, and hv_dbf
frees its slot on the record marked ``last_in_slice``, so the first and
last flags mark the picture and not the intervals. ``vld_cmd_result``
reports ``pic_mbs``, the concealed count and the error flag two cycles
after the last record has been taken.

Restart intervals
~~~~~~~~~~~~~~~~~

An interval ends after ``jpeg.restart_interval`` MCUs (0 for none), which
need not end a row. When the last MCU of an interval that is not the
last of the picture has been recorded and hv_vld_jpeg is idle, the
sequencer requests a search for the next marker from the current bit
offset. hv_bsf begins it at the next byte boundary, so the padding bits
and any fill bytes are skipped. The marker that ends interval k is RSTn
with n equal to k modulo 8 (ITU-T T.81 Table B.1), and that marker starts
interval k + 1. The picture ends with its last
MCU. Data after it, the EOI marker included, is not read.

Errors and resync
~~~~~~~~~~~~~~~~~

================================== ==================================================================
Error                              Detected as
================================== ==================================================================
invalid Huffman code or category   ``code_error`` of a block
coefficient index past 63          ``index_error`` of a block
data past the next marker or end   ``past_end`` of a block
wrong or missing RSTn              an RSTn other than the one that ends the interval
EOI before the last MCU            EOI found by a search, or a block past the end
no marker before the end address   search result without a marker
cycle limit                        4096 cycles (``PARSE_MB_CYCLE_LIMIT``) on one MCU, not counting
                                   cycles in which the decoder's output is held
unusable slice entry               ``entry_error``, every MCU is concealed without a fetch
================================== ==================================================================

A block error ends its MCU. hv_vld_jpeg is cleared, and the quadrants
already queued for that MCU are dropped by the sender, so the MCU is
recorded as ``MB_CONCEAL`` only. Without restart intervals every MCU from
the failing one to the end of the picture is concealed. With restart
intervals the sequencer searches from the bit offset of the error, as at
the end of an interval, or from the marker that ended the data when the
MCU read past it.

The search is resolved as follows. Let ``b`` be the number of the
interval after the one in which the error occurred, or of the next
interval when the search follows a complete interval. An RSTn is taken to
start interval ``b + ((n + 1 - b) mod 8)``, the first interval from ``b``
on that follows an interval whose number is n modulo 8. Every RSTn
therefore lies after the current
MCU, and no MCU is decoded twice. The MCUs from the current position to
the first MCU of that interval are concealed, and decoding resumes after
the marker with the DC predictors reset. An EOI, the end of the data
without a marker, or an RSTn that names an interval after the last
conceals every MCU to the end of the picture. Another marker is skipped
and the search is repeated. Note that a run of eight
or more lost RSTn markers resumes decoding eight intervals early, because
the number only identifies the interval modulo 8. Every error sets
``parse_error``, a correct RSTn after a complete interval does not, and
every concealed MCU is counted.

Verification and results
~~~~~~~~~~~~~~~~~~~~~~~~

``make unit_jpeg_mcu`` runs hv_vld in JPEG pictures fed by hv_bsf from a
memory model, with the pictures of ``unit_jpeg`` and those of
``dv/tests/cases/jpeg_mcu_pictures.txt`` (a gray picture 600 pixels wide,
intervals of one MCU, of one MCU row, and intervals that end in mid-row),
and the 1920x1080 4:2:2 picture of ``dv/tests/cases/jpeg_mcu_large.txt``
(135 MCU rows), which runs once without stalls.
Every record, its quadrants and the result are compared with
``decode_scan`` of the reference model, which decodes the stored scan
bytes with the procedures of ITU-T T.81 and applies the resync rule above.
Each picture runs under four traffic patterns (AXI latency 2 to 300
cycles, gaps in the read data, and the coefficient and record links ready
20 % to 100 % of the cycles) with its data address at a random byte
offset (the run fails unless every offset of a beat occurs), once with an engine clear in mid picture followed by the picture
again, and seven times damaged: bit flips, a run of ``FF`` bytes, a cut
end address, a changed RSTn number, a removed RSTn, an EOI in place of an
RSTn (or inserted, without intervals) and an unusable slice entry. It
also runs with each of the markers ``FF01``, ``FF02``, ``FF80``, ``FFC4``,
``FFE0`` and ``FFFE`` inserted at a random byte of the entropy-coded
data, with ``FF FF 00`` and ``FF FF FF 00`` inserted in the same way, and
with the data in front of an RSTn and in front of EOI cut so that an MCU
reaches the marker early, once with one to four fill bytes in front of
the marker. One more run places one to four fill bytes in front of every
RSTn and of EOI, and its records must equal those of the clean picture.
The expected records of the
damaged runs come from ``decode_scan``, except that an unusable slice
entry conceals every MCU. They must also agree with the bench's own
derivation of the rule on the damaged bytes, and in the marker runs with
a third one from the MCU ends of the clean picture. The run fails unless
each inserted marker and each ``FF`` run makes an MCU fail in pictures
with and without restart intervals, and unless an MCU reaches an RSTn
and EOI early, also behind fill bytes.
Every picture must complete within ``5000*M + 100000`` cycles.
``hv_vld_mcu_chk``, ``hv_vld_jpeg_chk`` and the checkers of hv_vld and
hv_bsf are bound.

=================================================================== ================
Result of ``make unit_jpeg_mcu``, seed 1                            Value
=================================================================== ================
pictures, of which known failures                                   20, 4
damaged runs, of which with an error                                321, 311
runs with a marker inside the data                                  170
runs with ``FF FF 00`` or ``FF FF FF 00`` inside the data           38
runs with fill bytes in front of every marker                       19
records compared with the model, of which concealed                 48,742, 9,829
coefficient blocks (quadrants) compared                             186,040
cycles per MCU over the pictures without stalls                     50.40
cycles per 8x8 block over the same pictures                         15.35
MCUs of the 1920x1080 4:2:2 picture, cycles per MCU                 16,200, 21.76
=================================================================== ================

The rate is measured from ``cmd_pic_start`` to the result, at an AXI
latency of 2 to 6 cycles with every link ready, over the 15 small
pictures that are not known failures (1,186 MCUs). It includes the fetch of the first
data and the marker search at the end of every restart interval. The
known failures are the four pictures of ffmpeg's mjpeg encoder at 4:2:2
and 4:4:4, which that encoder writes with luma factors 2x2 and 1x2 and
chroma factors 1x2. Their MCUs of eight and six blocks fit neither
``D_STD0`` nor the record layout of JPEG MCUs, so they are listed in
``dv/unit/jpeg/known_failures.txt`` and decoded as the descriptor's
sampling, which the model does not match.

At the top level the JPEG cases of ``dv/tests/top_tests.txt`` decode
every picture bit-exact to the reference model in both builds (``bash
dv/tests/run_top.sh NAME``), except the two MJPEG files of ffmpeg's
4:2:2 and 4:4:4, whose sampling factors no descriptor can describe
(``jpeg_ff422``, ``jpeg_ff444``). There the rate is set by the pipeline
after the parse stage and by the memory latency, not by the sequencer.
The harness counts from the first slice-data read to the last write
response of the picture.

========================== ===== ======================= =========== ==========
Case                       Build Picture                 AXI latency Cycles/MCU
========================== ===== ======================= =========== ==========
``jpeg_cj_422_1080``       full  1920x1080 4:2:2         60 to 300   124.6
``avc_jpeg_cj_422_1080``   avc   1920x1080 4:2:2         60 to 300   127.8
``jpeg_cj_444_2304``       full  4096x2304 4:4:4         60 to 300   63.7
``usage_t720_cam_pics3``   full  640x360 4:2:0           60 to 300   182.8
``jpeg_ff420_gop15``       full  320x240 4:2:0           1 to 40     87.8
``jpeg_cj_444_default``    full  72x56 4:4:4             1 to 40     67.0
``jpeg_cj_gray_600``       full  600x200 gray            1 to 40     40.2
========================== ===== ======================= =========== ==========

In ``usage_t720_cam_pics3`` the JPEG pictures alternate with the
pictures of a 1280x720 H.264 stream.

Gray pictures run at the 40-cycle interval of hv_itq's 8x8 path at any
latency (40.1 and 40.5 cycles per MCU for ``cj_gray_600`` at 2 to 6 and
60 to 300 cycles, run directly with ``obj_full/hv_sim --axi-lat``). Pictures with chroma slow down with the latency:
``cj_422_default`` takes 87.7 and 140.9 cycles per MCU and the first
picture of ``ff420_q3`` 105.8 and 219.3 at 1 to 40 and 60 to 300
cycles. The figures agree with a limit of the write path, which was
worked out from the burst counts and not traced. hv_mif keeps at most
eight write bursts outstanding, and the raster writer sends bursts of
about 64 bytes, 4.05 per MCU of ``jpeg_cj_422_1080`` and 6.6 per MCU of
``jpeg_ff420_q3``. At a mean latency of 180 cycles eight bursts in
flight take at least 91 and 149 cycles for such an MCU, while a gray MCU
needs one burst.

MPEG-2 parse path
-----------------

The MPEG-2 slice and macroblock layers are parsed by ``hv_vld_m2``,
which sits in hv_vld beside the H.264 layers and the JPEG MCU sequencer
behind the mode mux described under "Wiring into hv_vld". Four modules
make up the path:

=================== ================================================================
Module              Function
=================== ================================================================
``hv_vld_m2``       slice search, slice header, macroblock layer, concealment, result
``hv_vld_m2_tab``   code tables of ITU-T H.262 Annex B and both scans, as case
                    statements written by ``scripts/gen_m2_tables.py`` from the
                    model's tables
``hv_vld_m2_blk``   levels of the block in natural order, one symbol per cycle
``hv_vld_m2_out``   split into 4x4 quadrants, record queue, sender
=================== ================================================================

``hv_vld_m2`` reads the view of hv_vld_bits like the other decoders and
emits ``mb_syn_t`` records and ``coef_blk_t`` blocks in the layout of
"MPEG-2 macroblocks" above. Its ports follow those of ``hv_vld_mcu``:

=========================== ===== ==================== =============================================
Port                        Dir.  Type                 Content
=========================== ===== ==================== =============================================
``cmd_pic_start``           in    logic                picture start, taken when ``standard`` is
                                                       ``STD_MPEG2``
``cmd_pic_cfg``             in    ``pic_cfg_t``        ``structure``, ``width_mbs``, ``height_mbs``,
                                                       ``pic_mbs`` and ``mpeg2``
``cmd_eng_clear``           in    logic                drops the picture
``m2_idle``                 out   logic                nothing in flight
``cmd_vld_slice_valid``     in    logic                the picture's slice entry
``m2_slice_ready``          out   logic                entry taken
``cmd_vld_slice``           in    ``slice_cmd_t``      slot, data and end address, ``entry_error``
``m2_result_valid``         out   logic                result pulse
``m2_result``               out   ``parse_result_t``   ``pic_mbs``, concealed count, error flag
``m2_start_valid``          out   logic                fetch start
``bsf_vld_start_ready``     in    logic                start taken
``m2_start``                out   ``bsf_start_t``      ``BSF_MODE_RAW``, address, end address
``view_valid``, ``view``    in    ``bsf_view_t``       the view of hv_vld_bits
``m2_consume_valid``        out   logic                bits consumed
``m2_consume_bits``         out   6 bits               1 to 32, zero when nothing is consumed
``m2_itq_coef_valid``       out   logic                quadrant valid
``itq_vld_coef_ready``      in    logic                quadrant taken
``m2_itq_coef``             out   ``coef_blk_t``       quadrant
``m2_itq_mb_valid``         out   logic                record valid
``itq_vld_mb_ready``        in    logic                record taken
``m2_itq_mb``               out   ``mb_syn_t``         record
=========================== ===== ==================== =============================================

Slices
~~~~~~

The slice entry covers the picture data, and the start is sent at its
data address with its end address. The path searches the view for slice
start codes itself instead of using the marker search of hv_bsf,
because it must know the byte address of every start code it finds. In
the search state it aligns to the next byte and then checks the 32 known
bits of the view for ``00 00 01``: a prefix at byte 0 is taken with its
code byte (32 bits consumed), one at byte 1 consumes 8 bits, and
otherwise 16, 24 or 32 bits are consumed, so no position is skipped that
could begin a prefix in bits not yet known. A code from 01 to AF starts a
slice and any other is passed over. The search ends when the view
reports ``overrun``, and the macroblocks not yet recorded are concealed
to the end of the picture.

A bit position from the data address is kept one cycle behind the
consumes. On every error the fetch is restarted at the byte after the
start code of the failed slice, so a start code that a damaged slice
consumed as data is found again, as the reference model does.

The slice header takes slice_vertical_position_extension when
``height_mbs`` is above 175 (a picture taller than 2,800 lines),
quantiser_scale_code and the extra bit, and then intra_slice_flag,
intra_slice, the reserved bits and each byte of
extra_information_slice in a cycle of their own. The DC predictors are
reset to ``1 << (7 + intra_dc_precision)``. Slices are numbered from 0 in
the order found, and the number steps at the end of a slice that
recorded at least one macroblock, concealed ones of a gap included. A
field picture has ``height_mbs / 2`` rows.

Macroblocks
~~~~~~~~~~~

Each state consumes one syntax element from the head of the view and
takes one cycle while the view is valid. The lengths of all codes come
from the tables, so the consume does not wait for range checks. An
invalid code reports a length of one bit, and the error is taken in the
same cycle.

=============== ================================================= =============================
State           Element                                           Cycles
=============== ================================================= =============================
``ST_ADDR``     macroblock_address_increment, escape and stuffing one per code, or the end of
                                                                  the slice (23 zero bits)
``ST_PLACE``    address check, gap or skipped run                 1
``ST_GAP``      ``MB_CONCEAL`` records up to a slice's first      1 per record
                macroblock
``ST_SKIP``     ``MB_P_SKIP`` or ``MB_B_SKIP`` records            1 per record
``ST_TYPE``     macroblock_type of the picture's coding type      1
``ST_FIELDS``   frame_motion_type or field_motion_type,           1
                dct_type, quantiser_scale_code
``ST_MV_CODE``  motion_vertical_field_select and motion_code      1 per component
``ST_MV_RES``   motion_residual and dmvector                      1 per component that has one
``ST_MARKER``   marker bit after concealment vectors              1
``ST_CBP``      coded_block_pattern_420                           1
``ST_DC_SIZE``  dct_dc_size_luminance or _chrominance             1 per intra block
``ST_DC_DIFF``  dct_dc_differential                               1 per intra block
``ST_COEF``     DCT coefficient, escape or end of block           1 per symbol
``ST_RECORD``   waits for the last block to be split, checks      1 without coded blocks, 3 to 6
                ``overrun``, sends the record                     after the last block
=============== ================================================= =============================

The motion type is inferred as frame prediction when
frame_pred_frame_dct hides it, and a P macroblock without forward motion
is recorded with the zero vector of its own parity (partition 1 or 2,
``ref_idx_l0[0]`` equal to the bottom-field flag). The coded differences
are recorded as ``delta`` of the standard, ``(|motion_code| - 1) *
2^r_size + motion_residual + 1`` with the sign of motion_code. Skipped
macroblocks carry the syntax that the standard infers for them: the
current quantiser_scale_code, frame prediction (field prediction of the same
parity in a field picture), forward motion in a P picture and the
directions of the previous macroblock in a B picture. A skipped
macroblock resets the DC predictors, and so does every non-intra
macroblock.

Coefficients
~~~~~~~~~~~~

Inside a block one symbol is decoded per cycle: a code of table zero or
one with its sign bit (17 bits at most), an escape with its 6-bit run
and 12-bit level (24 bits), or the end of block. The first coefficient
of a non-intra block reads ``1s`` as run 0 and level 1, which the table
module decodes beside the tables. ``hv_vld_m2_blk`` registers each
symbol, adds its run to the scan index in the next cycle, maps the index
through the zigzag or alternate scan and writes the level at its natural
position. An index past 63 is an error in that cycle. The intra DC level
is the predictor plus the differential, checked against
``[0, 2^(8 + intra_dc_precision))``.

At the end of a block the levels move to the output register of
``hv_vld_m2_blk``, and the end of block is held while that register is
still full. ``hv_vld_m2_out`` splits the register into quadrants as
``hv_vld_mcu_out`` does, with luma block ``b`` as quadrants ``4b`` to
``4b+3`` and the chroma blocks as 19 and 23, and queues up to 32 of them.
The record follows into a queue of four with its quadrant count and
``coef_sent``.

Errors
~~~~~~

================================== ==================================================================
Error                              Detected as
================================== ==================================================================
invalid code                       no entry in the table of the element
reserved or misplaced value        motion type 0, dual prime outside a P picture or with backward
                                   motion, quantiser_scale_code 0, f_code outside 1 to 9, a marker
                                   bit of 0, an escape level of 0 or -2048, an intra DC value out of
                                   range
coefficient index past 63          index of ``hv_vld_m2_blk``
macroblock address                 a slice's first macroblock beyond the row or not after the last
                                   one recorded, an increment that leaves the row, a skipped
                                   macroblock in an I picture or after an intra macroblock in a B
                                   picture
slice position                     a row at or beyond the picture, or a slice after the last
                                   macroblock
data past the end address          ``overrun`` of the view when a macroblock is recorded
cycle limit                        4096 cycles (``PARSE_MB_CYCLE_LIMIT``) on one macroblock, not
                                   counting cycles in which the output is held
unusable slice entry               ``entry_error``, every macroblock is concealed without a fetch
================================== ==================================================================

An error discards the macroblock being parsed. hv_vld_m2_blk is
cleared, a drop entry in the record queue removes the quadrants already
queued for it, and the fetch restarts as described under Slices. The
macroblocks from the failed one to the first macroblock of the next
slice, or to the end of the picture, are recorded as ``MB_CONCEAL`` and
counted, and so are macroblocks that no slice covers. Every error and
every such gap sets ``parse_error``. The result is sent when the data
has been searched to its end and the last record has left, so a slice
after the picture's last macroblock is reported as an error.

Verification and results
~~~~~~~~~~~~~~~~~~~~~~~~

``make unit_vld_m2`` runs hv_vld_m2 with hv_vld_bits and hv_bsf, fed
from a memory model at an AXI latency of 2 to 6 cycles, over the streams
of ``dv/tests/cases/mpeg2_vld_unit.txt``. They are encoded at test time
by ffmpeg's mpeg2video encoder (progressive and interlaced frames, field
DCT and field motion, B pictures with skipped macroblocks, intra VLC
format 1, alternate scan, the non-linear quantiser scale, DC precisions
of 9 and 10 bits, q 1 with noise for long blocks and escapes, a picture
of 2,880 lines with the vertical position extension, 1920x1088 and
4096x64) and written by the model's stream writer ``hv_mpeg2_gen``
(field pictures, dual prime in field and frame pictures, 16x8 motion,
concealment vectors, large f_code, several slices per row, extra slice
information). Every record is compared with the model's ``MbInfo`` and
``MbRecord`` (kind, position, slice number, flags, coded block pattern,
quantiser, dct_type, motion type, directions, field selects, coded
differences, dmvector and every level of every quadrant), the other
fields of ``mb_syn_t`` must be zero, and the result must match. Odd
pictures run with random backpressure on both output links, gaps in
the read data and a slower read port, and 30 % of the pictures after
the first of a stream are altered: flipped bytes, a cut end address, a
slice row moved backward or beyond the picture, quantiser_scale_code 0,
a hidden slice start code, an unusable slice entry, or eight
macroblock_stuffing codes inserted after a slice header. 5 % of the
pictures are cleared in mid picture and run again. ``hv_vld_m2_chk``
and the checkers of hv_bsf, hv_vld_bits and hv_fifo are bound.

=================================================================== ================
Result of ``make unit_vld_m2``, seed 1                              Value
=================================================================== ================
streams, pictures                                                   15, 85
altered pictures, pictures with an error in the model               13, 13
records compared with the model, of which concealed, skipped        26,729, 114, 9,438
coefficient blocks (quadrants) compared                             122,713
runs of 33 or more skipped macroblocks (macroblock_escape)          101
cycles per macroblock over the pictures without stalls              38.7
cycles per macroblock, 1920x1088 I and P pictures                   35.1
cycles per macroblock, streams of ``hv_mpeg2_gen``                  22.4 to 30.5
cycles per macroblock, 176x144 at q 1 with noise                    340.1
worst picture, longest time between two records                     340.1, 402 cycles
=================================================================== ================

The rate is measured from ``cmd_pic_start`` to the result on the even
pictures of each stream that are neither damaged nor cleared, at an AXI
latency of 2 to 6 cycles with every link ready. It includes the first
fetch and the search between slices. A macroblock costs about ten cycles
of header, vectors and record, one cycle per coded block for its end of
block (three in an intra block, with the DC size and differential) and
one cycle per coefficient, so a macroblock of more than about 270
coefficients needs more than the stage budget of 300 cycles. Only the intra pictures of the
stream at q 1 with noise reach that.

The code tables of hv_vld_m2 are written as parallel cases, because with
priority cases the path from the view to ``m2_consume_bits`` missed
425 MHz in a unit run.

Wiring into hv_vld
~~~~~~~~~~~~~~~~~~

hv_vld holds hv_vld_m2 as ``g_mpeg2.u_m2`` beside ``u_mcu``. It takes the
picture start and configuration, the engine clear, the slice command,
``bsf_vld_start_ready``, the view of ``u_bits`` and the ready signals of
hv_itq, and uses neither the marker search nor the table writes. Three
one-hot registers, ``h264_pic``, ``jpeg_pic`` and ``mpeg2_pic``, are
loaded from ``cmd_pic_cfg.standard`` at ``cmd_pic_start`` and select the
decoder that drives the stage. ``h264_pic`` is set after reset. The H.264
slice sequencer receives no picture start in a JPEG or MPEG-2 picture, so
the CAVLC and CABAC layers stay idle, and hv_vld_mcu and hv_vld_m2 each
start only on a picture of their own standard.

======================================== ===================================================
Output of hv_vld                         Source
======================================== ===================================================
``vld_cmd_slice_ready``                  decoder of the picture's standard
``vld_cmd_result``                       decoder of the picture's standard
``vld_bsf_start``                        decoder of the picture's standard
``vld_itq_coef_valid``, ``vld_itq_coef`` decoder of the picture's standard
``vld_itq_mb_valid``, ``vld_itq_mb``     decoder of the picture's standard
``vld_cmd_result_valid``                 OR of the three decoders
``vld_bsf_start_valid``                  OR of the three decoders
``vld_cmd_idle``                         AND of the three decoders
``vld_nbr_syn_wr_valid``                 H.264 slice sequencer, only in H.264 pictures
``vld_nbr_syn_up_ready``                 H.264 layers, held high in JPEG and MPEG-2 pictures
``vld_cmd_slot_free_valid``              H.264 slice sequencer
``vld_bsf_search_valid``                 hv_vld_mcu
======================================== ===================================================

A selected output is one and-or level behind its decoder, because the
selects are registers. The consumes of the four decoders (CAVLC, CABAC,
JPEG and MPEG-2) are merged by an OR in front of the offset register of
``u_bits``. A decoder that is not running consumes nothing and drives
zero bits, so the merge needs no select and adds one input to the OR of
the bitstream loop. No output of the stage gains a register or a cycle.
In an MPEG-2 picture no upper-row record is written, and every
bundle that hv_nbr offers is taken and ignored, as in a JPEG picture.
hv_vld_m2 frees no slot itself, because its records carry the slot of
the picture's single slice entry and the last one is marked
``last_in_slice``.

The parameter ``MPEG2_EN`` (1 by default) leaves the instance out when it
is 0. hv_top passes ``!AVC_BUILD``, so the avc build has no MPEG-2 parse
path. ``mpeg2_pic`` then stays 0 and a picture start of any standard other
than JPEG goes to the H.264 slice sequencer, as before the path was
added, so that build relies on hv_cmd not to start an MPEG-2 picture.
Both file lists name the package and the four modules of the path, as
they name ``hv_mvp_m2``, and ``rtl/hv_chk.f`` binds ``hv_vld_m2_chk``,
which is then active in the full build. ``hv_vld_chk`` exempts MPEG-2
records from the H.264 record rules that they break by design (syntax in
the inter fields of intra records with concealment vectors, partition 3
in skipped records) and requires the field bit of an MPEG-2 record to be
clear. It also asserts that the MPEG-2 path consumes only in MPEG-2
pictures and is then the only decoder that consumes.

``make unit_vld_m2_stage`` runs the bench of ``unit_vld_m2`` through
hv_vld (``tb_m2_top`` with ``STAGE`` 1), connected as hv_top connects
it, with the reference and table writes idle, ``cfg_vld_inter_enable``
high and every checker of hv_vld bound. hv_nbr is modelled by an
upper-row bundle offered in every cycle from the first picture start.
Besides every comparison of ``unit_vld_m2``, the bench asserts that each
bundle is taken and that no upper-row record, slot release or marker
search leaves hv_vld. With seed 1 it compares the same 26,729 records
and 122,713 quadrants as ``unit_vld_m2`` and gives the same cycle
counts, because the mode mux adds no cycle.

Errors in the pipeline
----------------------

The parse stage reports each picture's result on ``vld_cmd_result_valid``
with ``parse_result_t`` (macroblocks and concealed macroblocks) when the
last record has left it. Units after the parse stage never detect errors,
because every record they receive is well formed.

Memories
--------

Every RAM of the block is an instance of ``hv_ram_1r1w`` (one read port
and one write port) or ``hv_ram_sp`` (one port) from ``rtl/common``. Both
read with a latency of one cycle, and the read data holds until the next
read. A read of ``hv_ram_1r1w`` at the address written in the same cycle
returns the old word, and a write to ``hv_ram_sp`` leaves its read data
unchanged. Every write is a whole word, so no unit needs a write mask.

An array of up to 4,096 bits is kept in flops. When ``HV_ASAP7_MACROS``
is defined, as it is for synthesis, a larger ``hv_ram_1r1w`` is built from
ASAP7 fakeregfile macros (1R1W) and a larger ``hv_ram_sp`` from fakeram7
macros (one port, no write mask). The wrapper tiles the width with zero
padding and the depth with a row select from the upper address bits, and
it takes the macro whose tiling has the least area with its 2 µm halo.
The row of the last read is registered, so the output holds while no read
is made. Simulation models of the macros are in ``rtl/common/asap7``. They
have the same ports and read latency as the macros, and ``make ram_check``
runs every size in use with and without the define against a reference
model.

``hv_fifo`` keeps its storage in flops up to 4,096 bits. A larger FIFO
stores its words in ``hv_ram_1r1w`` in every build and reads them ahead
into three output registers, so its output comes from flops and
``out_ready`` has no path to the RAM. A word can enter and leave in every
cycle. A fetch is started when the RAM holds a word and the output
registers have room for it beside any fetch already in flight. A written
word bypasses the RAM when the RAM holds no older word and the output
registers have room, also while a fetch is in flight, in which case the
fetched word is placed first and the written word behind it.

In both forms ``out_valid`` is asserted exactly when ``count`` is non-zero.
A word written to an empty FIFO is therefore offered in the next cycle,
and ``out_valid`` never falls while a word is stored, which a memory
client needs to keep a write burst free of gaps. ``hv_fifo_chk`` asserts
this rule, and ``make ram_check`` runs both forms with the checker bound
against a reference queue that also counts every cycle in which
``out_valid`` disagrees with it.

The RAM instances are the same in the full and AVC builds.

========= ================================= ============= ====== ========================
Unit      Instance                          Depth x width Bits   Implementation
========= ================================= ============= ====== ========================
hv_bsf    ``u_fetch.u_buffer``              64 x 128      8,192  2 fakeregfile_64x64
hv_vld    ``u_coef.g_ram[0..3].u_blocks``   16 x 256      4,096  flops
hv_vld    ``u_out.g_group[0..3].u_payload`` 16 x 312      4,992  7 fakeregfile_32x46 each
hv_vld    ``u_mcu.u_out.u_quad_fifo``       32 x 261      8,352  6 fakeregfile_32x46
hv_itq    ``u_bank_even``                   32 x 256      8,192  6 fakeregfile_32x46
hv_itq    ``u_bank_odd``                    32 x 256      8,192  6 fakeregfile_32x46
hv_itq    ``g_scale[0..1].u_scale``         28 x 32       896    flops
hv_ipred  ``u_res_ram``                     48 x 144      6,912  3 fakeregfile_64x64
hv_dbf    ``u_filt.u_in.u_in_ram``          64 x 128      8,192  2 fakeregfile_64x64
hv_dbf    ``u_nv12.u_gather_ram``           256 x 128     32,768 4 fakeregfile_128x64
hv_dbf    ``u_out.u_data_fifo``             28 x 145      4,060  flops
hv_nbr    ``u_syn.u_ra_ram``, ``u_wb_ram``  16 x 128      2,048  flops
hv_nbr    ``u_unf.u_ra_ram``, ``u_wb_ram``  32 x 128      4,096  flops
hv_nbr    ``u_flt.u_ra_ram``, ``u_wb_ram``  64 x 128      8,192  2 fakeregfile_64x64 each
hv_nbr    ``u_mot.u_ra_ram``, ``u_wb_ram``  16 x 128      2,048  flops
hv_nbr    ``u_col.u_ram``                   64 x 128      8,192  2 fakeregfile_64x64
hv_mvp    ``u_tbl.u_ent_l0``, ``u_ent_l1``, 128 x 40      5,120  1 fakeregfile_128x64 each
          ``u_ent_direct``
hv_mvp    ``u_tbl.u_wgt_l0``, ``u_wgt_l1``  128 x 51      6,528  1 fakeregfile_128x64 each
hv_mvp    ``u_tbl.u_colmap``                64 x 32       2,048  flops
hv_mcf    ``g_ram[0..7].u_ram``             128 x 128     16,384 2 fakeregfile_128x64 each
hv_interp ``u_wgt.u_hold_ram``              24 x 128      3,072  flops
hv_interp ``u_buf.g_lane[0..7].u_ram``      48 x 16       768    flops
hv_cmd    ``u_ctx.u_cpl_ram``               128 x 70      8,960  2 fakeregfile_128x64
hv_cmd    ``u_regs.u_dpb_lo``               272 x 24      6,528  3 fakeregfile_128x64
hv_cmd    ``u_regs.u_dpb_hi``               272 x 8       2,176  flops
hv_cmd    ``u_fetch.u_tbl_ram``             144 x 128     18,432 4 fakeregfile_128x64
hv_cmd    ``u_ref.u_buf``                   32 x 128      4,096  flops
========= ================================= ============= ====== ========================

The output stage of hv_vld keeps four macroblock entries (5,092 bits
with their steering fields). The payload of an entry (``mb_info_t`` and
``mb_inter_syn_t``, 1,245 bits) is split over four RAMs of seven macros,
each with its own registered copies of the write and read enables and
addresses, so that no net before placement reaches more than seven
macros. Only four of the 16 words of each RAM are used, because the
declared size keeps every group above the flop limit like the store as a
whole. An entry is written one cycle after it is taken, from a register
without an enable, and the record leaves straight from the read data of
the macros, which hold it until the next read. The steering fields
(slot, ``last_in_pic``, bank and ``coef_sent``) stay in flops.

No unit instantiates ``hv_ram_sp``. hv_itq splits its coefficient blocks
over two banks so that one cycle reads an even and an odd block, because
a fakeregfile has one read port.

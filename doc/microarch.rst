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

Every pipeline unit drives an ``idle`` output (``<unit>_cmd_idle``) that
is high when it holds no work of the current picture. hv_cmd completes a
picture when the writer has reported ``dbf_cmd_pic_done`` (the write
response of the picture's last write has been received), every unit is
idle and hv_mif reports no transaction outstanding.

``cmd_eng_clear`` is a one-cycle pulse given after hv_mif has drained at
an engine reset. Every unit returns to its reset state on it, exactly as
after ``rst_n``, except hv_cmd's registers, context, rings and completion
FIFOs.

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
SliceQPY and filter controls (QP 26 and filter controls 0 when its slice
entry could not be used), DC modes and a CBP of zero. Because a gap at
the start of the picture takes the next slice's number, consumers treat
``MB_CONCEAL`` as unavailable by its kind, not by its slice number.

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

Bitstream fetch
---------------

The parse stage starts the fetch of each slice with
``vld_bsf_start_valid``, ``bsf_vld_start_ready`` and ``bsf_start_t``:
byte address and bit offset of the first bit, the byte address one past
the end of the NAL unit (or of the picture data) and the unstuffing mode.
hv_bsf drops everything it holds and every read response still
outstanding from the previous start.

hv_bsf presents ``bsf_vld_view`` (``bsf_view_t``) with
``bsf_vld_view_valid``. The window holds the next 64 bits of the RBSP,
MSB first, and is valid when at least 32 of them are known. Beyond the
end, zeros are shifted in and ``overrun`` is set once a consumed bit lies
past the end, so a consumer never waits. The parse stage consumes ``n``
bits (1 to 32) with ``vld_bsf_consume_valid`` and ``vld_bsf_consume_bits``
in a cycle where the view is valid, and the next view appears in the
following cycle. ``bit_pos`` is the bit position inside the current byte,
``bits_left`` the RBSP bits left to the end (exact when
``bits_left_exact``), and ``trailing`` is high when the rest of the NAL
unit is exactly one ``1`` followed by zeros (``more_rbsp_data()`` is
false). ``ue_len``, ``ue_value`` and ``se_value`` decode the Exp-Golomb
code at the head of the window. ``ue_valid`` is low when the code has 16
or more leading zeros, which no element of slice data may use.

Upper-row context
-----------------

hv_nbr keeps three classes of upper-row context now (syntax, unfiltered
rows and filtered rows). For each class the producing stage writes one
record per macroblock in decoding order, and the consuming stage reads
one bundle per macroblock in decoding order.

======== ============ ============= ======================== =================
Class    Record       Producer      Consumer bundle          Bits per record
======== ============ ============= ======================== =================
syntax   ``nbr_syn_t`` hv_vld       ``nbr_syn_up_t``         512
unfilt.  ``nbr_unf_t`` hv_ipred     ``nbr_unf_up_t``         1024
filtered ``nbr_flt_t`` hv_dbf       ``nbr_flt_up_t``         2048
======== ============ ============= ======================== =================

The write ports are ``<producer>_nbr_<class>_wr_valid``, ``_ready`` and
the record, and the read ports ``nbr_<consumer>_<class>_up_valid``,
``_ready`` and the bundle. A bundle for macroblock (x, y) carries the
record of (x, y-1) and, for the syntax and unfiltered classes, of
(x+1, y-1), each with an availability flag that is low outside the
picture. Availability by slice is decided by the consumer from the slice
numbers in the records. A bundle is delivered once the records it
carries have been written, and hv_nbr waits for no other record.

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
  sample i in byte 2i+1), the rows above them in MBAFF pairs
  (``luma_prev``, ``chroma_prev``), kind, slice number and field flag.
* filtered: luma rows 24 to 31 and chroma rows 12 to 15 of a pair, or in
  other pictures luma rows 12 to 15 in entries 4 to 7 and chroma rows 4
  to 7 in entries 0 to 3, together with QPY, kind, slice number, 8x8
  transform flag, and the non-zero flags and motion of the bottom 4x4
  blocks from left to right (``luma4x4BlkIdx`` 10, 11, 14, 15). hv_dbf writes the record of a macroblock
  after the left edge of its right neighbour has been filtered, so it is
  final except for the rows that the top edge of the macroblock below
  changes.

In MBAFF frames the producers still write one record per macroblock.
hv_nbr keeps the bottom macroblock's record as the pair's record, and
both macroblocks of a pair receive the bundle of the pair above. The
syntax class needs both macroblocks of the pair above and will get a
second record when MBAFF decoding is built.

The records are stored bit for bit in the row scratch, one row of
records per class, and a read is issued only after the record it returns
has been written and its write response received, unless the record is
still in hv_nbr's write-behind buffer, in which case it is served from
there.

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
position may lie anywhere, far outside the picture included. hv_mcf
clamps every row and column to the picture (``pic_cfg_t`` width and
height in macroblocks), so samples outside it repeat the edge. ``field``
and ``bottom_field`` select field lines of the reference and are zero in
frame pictures.

A row holds the rectangle's samples from sample 0, left-aligned, and
zeros after the width. Chroma rows hold Cb and Cr interleaved (Cb of
pair i in sample 2i, Cr in sample 2i+1). ``error`` is set on a row that
contains data from a read that returned an AXI error.

``pred_cmd_t`` gives the partition's position in 4x4 units, its size in
luma samples, the luma quarter-sample and chroma eighth-sample phases,
the lists used and the weights. With ``weighted`` low the prediction is
the default one (a single list, or the rounded average of both).
With ``weighted`` high hv_interp applies the explicit formula of the
standard with the log2 denominators and the weights and offsets of the
command, for one list or both. hv_mvp gives implicit weights in the same
form (denominator 5, offsets zero). Offsets are already scaled for 8-bit
samples.

hv_interp sends the 24 predicted blocks of every inter macroblock (skipped
ones included) in block order 0 to 23, with the same block numbering as
the reconstructed blocks, after the last command of the macroblock
(``last_in_mb``). Intra and concealed macroblocks have no commands and no
predicted blocks. hv_ipred pairs the predicted blocks with the residual
blocks of the same index.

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
hv_nbr    read  low       co-located motion (with inter prediction)
hv_mcf    read  high      reference cache fills (with inter prediction)
hv_nbr    write high      row scratch
hv_nbr    write low       motion store (with inter prediction)
hv_dbf    write low       tiled and raster output
========= ===== ========= ============================================

hv_mif reports every read or write response other than OKAY to hv_cmd
(``mif_cmd_rd_error`` per client, ``mif_cmd_wr_error``), every suppressed
write burst (``mif_cmd_fence_error``), and ``mif_cmd_idle`` when no
transaction is outstanding and no burst is partly sent. While
``cmd_mif_drain`` is high it accepts no new client request.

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
into three output registers, so its output comes from flops and a word
can leave every cycle. A word that finds the RAM empty and an output
register free is written straight to the output registers, so a word
written to an empty FIFO is offered in the next cycle, as in the flop
form. ``make ram_check`` also runs this form against a reference queue.

The RAM instances are the same in the full and AVC builds.

======== ================================= ============= ====== ========================
Unit     Instance                          Depth x width Bits   Implementation
======== ================================= ============= ====== ========================
hv_bsf   ``u_fetch.u_buffer``              64 x 128      8,192  2 fakeregfile_64x64
hv_vld   ``u_coef.g_ram[0..3].u_blocks``   16 x 256      4,096  flops
hv_itq   ``u_bank_even``                   32 x 256      8,192  6 fakeregfile_32x46
hv_itq   ``u_bank_odd``                    32 x 256      8,192  6 fakeregfile_32x46
hv_itq   ``g_scale[0..1].u_scale``         28 x 32       896    flops
hv_ipred ``u_res_ram``                     48 x 144      6,912  3 fakeregfile_64x64
hv_dbf   ``u_filt.u_in.u_in_ram``          64 x 128      8,192  2 fakeregfile_64x64
hv_dbf   ``u_nv12.u_gather_ram``           256 x 128     32,768 4 fakeregfile_128x64
hv_dbf   ``u_out.u_data_fifo.g_ram.u_ram`` 32 x 145      4,640  4 fakeregfile_32x46
hv_nbr   ``u_syn.u_ra_ram``, ``u_wb_ram``  16 x 128      2,048  flops
hv_nbr   ``u_unf.u_ra_ram``, ``u_wb_ram``  32 x 128      4,096  flops
hv_nbr   ``u_flt.u_ra_ram``, ``u_wb_ram``  64 x 128      8,192  2 fakeregfile_64x64 each
hv_cmd   ``u_ctx.u_cpl_ram``               128 x 70      8,960  2 fakeregfile_128x64
hv_cmd   ``u_regs.u_dpb_lo``               272 x 24      6,528  3 fakeregfile_128x64
hv_cmd   ``u_regs.u_dpb_hi``               272 x 8       2,176  flops
hv_cmd   ``u_fetch.u_tbl_ram``             14 x 128      1,792  flops
======== ================================= ============= ====== ========================

No unit instantiates ``hv_ram_sp``. hv_itq splits its coefficient blocks
over two banks so that one cycle reads an even and an odd block, because
a fakeregfile has one read port.

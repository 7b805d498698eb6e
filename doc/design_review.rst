Design Review
=============

The architecture was reviewed before design work by reviewers who had
only the requirements and the plan. Each finding below was shown with a
failing case and changed the plan. The table gives the fix and the test
or run that covers it in this repository. Where no test exists yet, the
row says so.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 6 8 30 30 26

   * - ID
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - DR-1
     - critical
     - Slots freed when a slice's last macroblock left the writer, which
       waits a macroblock row for the edge below. 720p with 20-macroblock
       slices, or a 64-wide picture with one-macroblock slices, fills all
       four slots and parsing stops.
     - A slot is freed when the loop filter has filtered the slice's last
       macroblock. Data that later slices need travels in records and the
       upper-row context. The writer reads no slice state.
     - Top-level tests ``clip_i64_slice1mb``, ``clip_w4096_slice1mb`` (one-macroblock slices at 64 and 4096 wide) and ``clip_hd720_slice40`` (slices shorter than a row at 720p), each equal to ffmpeg.
   * - DR-2
     - critical
     - Two writers of the context RAM. A close and reopen with new DPB
       buffers during a picture was overwritten by the hardware's
       write-back, so the next picture wrote into buffers now owned by
       another stream. A doorbell could be lost the same way.
     - One writer per field. APB writes configuration, DPB addresses,
       ring and tail. Hardware writes head, sequence and counters. Close
       sets a closing flag and reopen is refused until the stream is idle.
     - ``unit_cmd`` (close and reopen with new buffers while a picture is in flight, doorbells during completions, OPEN while closing) and the top-level tests ``close_reopen`` and ``close_reopen_wide``.
   * - DR-3
     - critical
     - The engine reset posted ABORTED for the picture in flight while
       the head still pointed at it, so it was decoded and completed a
       second time.
     - The head moves only in the step that posts a completion. Prefetch
       never moves a head, and the reset discards prefetched descriptors.
       The drain completes presented AR/AW and started write bursts.
     - ``unit_cmd`` (engine reset in mid-picture with a prefetched descriptor of another stream, every picture completing exactly once) and the top-level tests ``eng_reset_mid`` and ``eng_reset_wide``.
   * - DR-4
     - critical
     - An AXI error on the descriptor read was decoded on, so the output
       buffer and DPB index came from garbage and the fence allowed stray
       writes.
     - Errors on ring, descriptor, slice-list or table reads complete the
       picture at once with AXI_ERROR and no writes. Slice-entry and
       reference-table errors conceal the slice. Only data reads continue.
     - ``unit_cmd`` (errors on ring, descriptor, slice-list and table reads) and the top-level tests ``err_read_arid0_*``, ``err_read_arid1``, ``err_read_arid2`` and ``err_write``. ``err_read_arid3`` and ``err_read_arid4`` inject errors on the co-located and reference-pixel reads of B and P clips, and the picture completes with AXI_ERROR while decoding goes on.
   * - DR-5
     - major
     - Backward slice entries were decoded again, putting two records per
       macroblock through the pipeline. A corrupt MPEG-2 slice with a
       64 MB length made the start-code search run for millions of cycles
       on a 48x48 picture.
     - Entries, start codes and markers whose first macroblock is not
       after the current one are errors and are skipped. Validation
       limits the slice count to the macroblock count and the length to
       the macroblock count times a per-standard maximum.
     - ``unit_vld`` (backward and duplicate entries, truncated and corrupted slices, the cycle limit), ``unit_cmd`` (DESC_ERROR for oversized lengths and slice counts) and the top-level tests ``damaged_*``, each completing with the concealed count checked against the reference model.
       For MPEG-2 the top-level cases ``mpeg2_bad_*`` (repeated and
       backward slice start codes, slice rows beyond the picture,
       dropped, corrupted and truncated slices in frame and field
       pictures) compare the concealed records, their pixels and the
       concealed count with the reference model. They are known failures
       until MPEG-2 is decoded at the top.
   * - DR-6
     - major
     - Read-ahead of upper-row context two macroblocks ahead fetched
       records that did not exist yet in a 48-wide picture.
     - A per-class scoreboard of the producer's last finished macroblock.
       Reads wait for their newest source and are served from the
       write-behind buffer or the stage output.
     - ``unit_nbr`` (pictures three macroblocks wide, consumers running ahead of their own records, the motion class waiting on its above-right record) and the top-level tests ``clip_i48_*`` and ``gen_w48_random``, equal to ffmpeg. The 48-wide P and B clips decode bit-exact in the reference model but do not run at the top yet.
   * - DR-7
     - major
     - In MBAFF a field pair below a frame pair needs pair rows 24 to 31,
       but only each macroblock's bottom rows were kept.
     - Pixel classes store the pair's last rows in frame order with the
       field flag. The left pair's 32-row column is kept for the whole
       current pair.
     - ``unit_ipred`` and ``unit_nbr`` cover the unfiltered pair
       records and the left pair column, ``unit_nbr`` the filtered and
       motion records of both macroblocks of each pair above, and
       ``unit_dbf_mbaff`` the mixed frame and field edges (207 MBAFF
       frames against the reference model, with frame macroblocks under
       field pairs). At the top, the cases ``mbaff_*`` and
       ``cabac_mbaff_*`` (libx264 clips in CAVLC and CABAC, I, P and B,
       both direct modes, explicit and implicit weights, 48 and 1920
       wide) and ``mbaff_gen_*`` (the stream writer's pairs with random
       field flags) decode bit-exact to ffmpeg and the reference model.
   * - DR-8
     - critical
     - MPEG-4 had no row scratch, so vector prediction and AC/DC
       prediction had no upper neighbours.
     - MPEG-4 pictures use the row scratch with a motion class and an
       AC/DC class.
     - None yet. MPEG-4 is not built.
   * - DR-9
     - major
     - A data-partitioned MPEG-4 packet has three sections but the plan
       ran two cursors.
     - Three passes, the last with three cursors in step.
     - ``unit_bsf`` covers the marker search the first pass uses. The
       three cursors and MPEG-4 are not built.
   * - DR-10
     - major
     - CABAC contexts in a macro behind a two-stage loop halve the bin
       rate, giving about 530 cycles per macroblock at 4K30.
     - Contexts in flops, both candidate next contexts read every cycle,
       range minus rLPS formed for all four quarters.
     - ``unit_cabac`` streams residual blocks through the engine and fails
       below 0.99 bins per cycle (it measures 1.000). ``synth_unit
       UNIT=cabac`` meets 2,353 ps with 200 ps uncertainty (+333.3 ps
       with the P and B elements). The CABAC cases of ``test_top``
       decode through hv_vld at the top.
   * - DR-11
     - major
     - Whole 16x4 line fills put bi-predicted macroblocks at about 4.5
       reference bytes per luma sample.
     - A valid bit per 16-byte row of each line. Misses fetch only the
       needed rows, merged into runs.
     - ``unit_mcf`` and ``perf_mcf`` (bytes per output sample and mean
       burst on synthetic 720p streams). At the top, ``usage_t720``,
       ``target_b2160`` and ``target_b352_scroll`` fail above 3.0
       reference bytes per output pixel over their B pictures, or below
       a mean burst of 4 beats. They run in ``make perf``, and short
       forms of them in ``test_top``.
   * - DR-12
     - major
     - Field lines in a frame-tiled macroblock are every other beat, so
       field accesses read twice the bytes or use one-beat bursts.
     - Interlaced streams store macroblock rows field-separated.
     - The layout is specified in the Interface Specification. The
       reference model writes it for frame, MBAFF and field pictures
       (``hv_model --hw-view`` in ``dv/model/run_field_clips.sh``), and
       ``unit_dbf`` checks the writer's field-picture bursts and row
       slots against a model of the layout. At the top,
       ``interlaced_frames_temporal`` and
       ``interlaced_frames_implicit_nv12`` decode interlaced streams of
       frame pictures into field-separated tiles, equal to ffmpeg and the
       model. The testbench compares every row slot, the NV12 rows of
       each field and the motion store rows of each field, and
       ``tb_unit`` checks that comparison against the model's writers.
       The field picture cases (``field_*``, ``cabac_field_*`` and the
       CABAC intra field streams ``cabac_gen_*field*``) decode CAVLC and
       CABAC field pairs of either parity order, with field and frame
       pictures mixed, 48 to 1920 wide, equal to ffmpeg and the model in
       the tile, the NV12 image and the motion store.

Second review
-------------

A second reading of the plan and the requirements found the following
cases.

.. list-table::
   :header-rows: 1
   :widths: 6 8 30 30 26

   * - ID
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - DR-13
     - critical
     - Nothing returned a ring head to a known value at reopen or reset.
       A stream reopened with a new ring kept its old head and took stale
       entries as submitted work, and after ``rst_n`` the open flags sat
       in a RAM without reset.
     - OPEN sets the head and the sequence number to zero and empties the
       completion FIFO. Open and closing flags and heads are reset flops.
     - ``unit_cmd`` (close and reopen, hardware reset in mid-traffic) and the top-level tests ``close_reopen`` and ``hw_reset_mid``.
   * - DR-14
     - critical
     - An error found on a prefetched descriptor completed "at once",
       moving the head past the picture still in flight, so records were
       taken for the wrong pictures.
     - An error found during prefetch stays with the prefetched picture
       and is posted at its turn, after the picture in flight.
     - ``unit_cmd`` (an AXI error on a prefetched picture keeps ring order) and the top-level test ``err_read_arid0_prefetch``.
   * - DR-15
     - major
     - A write response other than OKAY had no outcome, so a picture whose
       writes failed completed as good.
     - Any write error marks the picture AXI_ERROR. Decoding continues
       and the status is posted after the last write response.
     - Top-level test ``err_write`` (SLVERR on a write, picture completes with AXI_ERROR) and ``unit_mif`` (write error reporting).
   * - DR-16
     - major
     - JPEG and MPEG-2 concealment by DC prediction needed upper pixels
       that are stored nowhere, because those streams have no row
       scratch.
     - JPEG and MPEG-2 conceal from the left neighbour only, with gray
       where there is none.
     - For JPEG, ``make test_jpeg_model`` checks the model's concealed
       counts and the undamaged intervals of damaged pictures
       (``model_bad_*``), and the top-level cases ``jpeg_bad_*``,
       ``avc_jpeg_bad_wrong_rst`` and ``avc_jpeg_bad_code_gray`` compare
       the concealed MCUs, their pixels and counts with the model. For
       MPEG-2, ``mpeg2_bad_drop_i_row``, ``mpeg2_bad_truncated_i_left`` and
       ``mpeg2_bad_field_drop_i`` damage I pictures without a concealment
       reference, whose concealed macroblocks come from the left
       neighbour, and the other ``mpeg2_bad_*`` cases conceal by copy.
       They compare the concealed pixels with the model and are known
       failures until MPEG-2 is decoded at the top. At unit level
       ``unit_ipred`` conceals the macroblocks of the model's damaged
       I pictures (``truncated_i_left_dc``, ``drop_i_row3``) from the
       left and with gray in column 0, equal to the model.
   * - DR-17
     - major
     - Concealment copied from list 0 index 0, which does not exist in an
       I slice, and after a reference-table error came from a stale slot.
     - Every concealed macroblock uses the descriptor's concealment
       reference, or DC prediction when the descriptor marks none. The
       concealment reference index is validated with the descriptor.
     - Intra DC concealment: top-level tests ``damaged_*`` against the
       reference model. Copy concealment: ``corner_inter_corrupt`` and
       ``cabac_corner_inter_corrupt`` (damaged P and B slices) and
       ``unsupported_p_slices``, against the reference model.

Review of MPEG-2, MPEG-4 and JPEG
---------------------------------

Before MPEG-2, MPEG-4 and JPEG were built, the plan and the
specification of the built H.264 pipeline were read again for cases in
which the new standards decode a conforming stream wrongly, deadlock or
miss a budget.

.. list-table::
   :header-rows: 1
   :widths: 6 8 30 30 26

   * - ID
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - DR-18
     - critical
     - An MPEG-4 intra macroblock with ac_pred_flag set is de-scanned
       along the prediction direction, which hv_itq chooses from the
       neighbours' DC values a stage after hv_vld had placed the levels
       in zigzag order.
     - hv_vld sends the levels of such blocks in scan-position order
       with a record flag, and hv_itq places them once it has chosen the
       direction.
     - None yet. MPEG-4 is not built.
   * - DR-19
     - critical
     - The JPEG MCU grid was taken from 16-pixel sizes. A 1920x1080
       4:2:2 picture (135 MCU rows) was decoded as 136 rows, a 600-wide
       gray picture was sheared, and the 147,456 MCUs of 4096x2304
       4:4:4 overflowed 17-bit counts.
     - The MCU grid is the crop window rounded up to the MCU size, and
       sizes and counts hold 147,456 MCUs.
     - ``make test_jpeg_model`` checks the model's counts of
       ``model_cj_422_1080`` (16,200 MCUs), ``model_cj_gray_600``
       (1,875) and ``model_cj_444_2304`` (147,456). The top-level cases
       ``jpeg_cj_422_1080``, ``avc_jpeg_cj_422_1080``,
       ``jpeg_cj_gray_600``, ``avc_jpeg_cj_gray_600`` and
       ``jpeg_cj_444_2304`` (``make perf``) check the completion counts
       against the model.
   * - DR-20
     - critical
     - Every MPEG-4 video packet and H.263 GOB carried slice number 0,
       so vector and AC/DC prediction crossed packet boundaries.
     - The parse stage numbers the slices, packets, GOBs and restart
       intervals it finds, and the number travels in every record and
       upper-row context record.
     - H.264 slices are numbered this way and covered by the multi-slice
       top-level tests (``clip_i64_slices3``, ``clip_i64_slice1mb``).
       MPEG-2 and MPEG-4 are not built at the top. For JPEG the monitors
       compare each MCU record's restart interval number with the model
       in ``jpeg_cj_*_restart_*``, ``jpeg_split_rst`` and ``jpeg_bad_*``.
       For MPEG-2 they compare the slice number of every record, with up
       to three slices in a row in ``mpeg2_gen_slices_mid_row`` and the
       other ``mpeg2_gen_*`` cases and one slice per row in the ffmpeg
       clips, known failures until MPEG-2 is decoded at the top.
   * - DR-21
     - major
     - The second field of a P frame in field-coded MPEG-2 predicts the
       opposite parity from the first field of its own frame, but the
       descriptor named only the previous reference frame.
     - The opposite-parity reference of a second P field, and its
       dual-prime prediction, is the first field in the picture's own
       target buffer.
     - ``unit_mvp_m2`` at unit level: the second P fields of the
       ``hv_mpeg2_gen`` field streams read the opposite parity from
       ``target_dpb`` in field, 16x8 and dual-prime predictions, checked
       against the buffers the reference model read (coverage bins
       ``second_field_target`` and ``second_field_dual_prime``).
       The reference model predicts second fields this way and matches
       ffmpeg on the stream writer's field pairs (``make model_mpeg2``).
       At the top, ``mpeg2_gen_fields176``,
       ``mpeg2_gen_fields_bottom_first`` and
       ``mpeg2_gen_dual_prime_fields`` decode P/P field pairs whose
       second field predicts from the first, with dual prime in second
       fields in the last. Their second P fields carry D_STD0[10], and
       the cases compare the field selects and vector differences at the
       vld->itq link and the pixels with the model, and the frames with
       ffmpeg. The reference-read checker requires the samples of the
       first field to be read from the target buffer after its writes.
       ``tb_unit`` fails a second field that takes them from the forward
       reference. In ``mpeg2_desc_refs_unread`` the second field of the
       first frame, which predicts only from its first field, names a
       forward reference not below N_DPB, so a read of the forward
       reference completes it with FENCE_ERROR instead of OK. The
       top-level cases are known failures until MPEG-2 is decoded at the
       top.
   * - DR-22
     - major
     - One window shared by the three cursors of a data-partitioned
       MPEG-4 packet refetched from memory at every cursor change, two
       AXI round trips per macroblock, so long packets tripped the parse
       limit.
     - Each cursor has its own refill buffer fed by the slice-data
       client, and the parse limit counts a data-partitioned packet as a
       whole.
     - None yet. The cursors and MPEG-4 are not built.

// =============================================================================
// vgm_coord_gen_checker.sv : coordinate generator protocol assertions
// =============================================================================
module vgm_coord_gen_checker
  import vgm_pkg::*;
  import vgm_coord_pkg::*;
(
  input logic                                 clk,
  input logic                                 rst_n,
  input logic                                 pose_coord_line_valid,
  input logic                                 coord_pose_line_ready,
  input coord_line_t                          pose_coord_line,
  input logic                                 line_receive_open,
  /* verilator lint_off UNUSEDSIGNAL */
  input band_entry_t                          line_receive_entry,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic                                 uv_cell_load,
  input logic                                 uv_cell_live,
  input logic                                 w_cell_pop,
  input logic                                 w_cell_valid,
  input logic                                 setup_cell_push,
  input logic                                 cell_push_ready,
  input logic        [  CELL_SLOTS-1:0]       cell_full,
  input logic        [  CELL_PTR_W-1:0]       cell_write,
  input logic                                 coord_mesh_line_valid,
  input logic        [      LINE_W-1:0]       coord_mesh_line,
  input logic        [ FRAME_TAG_W-1:0]       coord_mesh_frame_tag,
  input logic                                 mesh_coord_ready,
  input logic                                 coord_mesh_rd_en,
  input logic                                 coord_mesh_rd_trace,
  input logic                                 coord_mesh_trace_line_valid,
  input logic                                 mesh_coord_trace_ready,
  input logic                                 coord_cache_trace_valid,
  input logic                                 cache_coord_trace_ready,
  input trace_seg_t                           coord_cache_trace,
  input logic                                 trace_push,
  input logic                                 trace_push_ready,
  input logic                                 trace_look_want,
  input logic                                 trace_flip_want,
  input logic                                 trace_start_look,
  input logic                                 trace_start_flip,
  input logic                                 trace_last_flip,
  input logic                                 trace_flip_segment,
  input logic                                 trace_flip_restart,
  input logic                                 trace_flip_band_first,
  input logic                                 coord_cache_valid,
  input logic                                 cache_coord_ready,
  input coord_pair_t                          coord_cache_pair,
  input logic                                 xform_start,
  input logic                                 xform_running,
  input logic                                 advance,
  input logic        [  FOOTPRINTS-1:0]       recip_w_valid,
  input logic        [  FOOTPRINTS-1:0][26:0] recip_mant,
  input logic        [  FOOTPRINTS-1:0][27:0] recip_value,
  input logic        [2*FOOTPRINTS-1:0][29:0] est_top,
  input logic        [2*FOOTPRINTS-1:0][58:0] est_value,
  input logic        [  FOOTPRINTS-1:0][79:0] mid_u_full,
  input logic        [  FOOTPRINTS-1:0][79:0] mid_v_full,
  input logic        [  FOOTPRINTS-1:0][78:0] mid_w,
  input logic                                 mid_pair,
  input logic        [2*FOOTPRINTS-1:0]       mid_live,
  input logic        [2*FOOTPRINTS-1:0][23:0] mid_k,
  input logic        [2*FOOTPRINTS-1:0][59:0] mid_low,
  input logic        [2*FOOTPRINTS-1:0][80:0] mid_sum,
  input logic        [2*FOOTPRINTS-1:0][80:0] mid_carry
);

  // ---------------------------------------------------------------------------
  // Pair output
  // ---------------------------------------------------------------------------
  a_pair_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    coord_cache_valid && !cache_coord_ready |=> coord_cache_valid);

  a_pair_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    coord_cache_valid && !cache_coord_ready |=> coord_cache_pair == $past(
      coord_cache_pair
  ));

  a_pair_even :
  assert property (@(posedge clk) disable iff (!rst_n)
    coord_cache_valid |-> !coord_cache_pair.tag.x[0]);

  // ---------------------------------------------------------------------------
  // Trace output
  // ---------------------------------------------------------------------------
  a_trace_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    coord_cache_trace_valid && !cache_coord_trace_ready |=> coord_cache_trace_valid);

  a_trace_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    coord_cache_trace_valid && !cache_coord_trace_ready |=> coord_cache_trace == $past(
      coord_cache_trace
  ));

  // Column starts reserve room for their segments
  a_trace_room :
  assert property (@(posedge clk) disable iff (!rst_n) trace_push |-> trace_push_ready);

  // Lookahead and flip lines take turns when both wait
  a_trace_turns :
  assert property (@(posedge clk) disable iff (!rst_n)
    trace_look_want && trace_flip_want && (trace_start_look || trace_start_flip) |->
      trace_start_flip == !trace_last_flip);

  c_trace_turn :
  cover property (@(posedge clk) disable iff (!rst_n)
    trace_look_want && trace_flip_want && (trace_start_look || trace_start_flip));

  a_trace_one_start :
  assert property (@(posedge clk) disable iff (!rst_n) !(trace_start_look && trace_start_flip));

  // A flip run is the first line of the flip band alone, traced in full
  a_trace_flip_first_line :
  assert property (@(posedge clk) disable iff (!rst_n)
    trace_flip_segment |-> trace_flip_restart && trace_flip_band_first);

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_trace_range
    a_trace_ordered :
    assert property (@(posedge clk) disable iff (!rst_n)
      coord_cache_trace_valid && coord_cache_trace.chan_valid[c] |->
        (coord_cache_trace.range[c].lo.tx <= coord_cache_trace.range[c].hi.tx) &&
        (coord_cache_trace.range[c].lo.ty <= coord_cache_trace.range[c].hi.ty));
  end

  // ---------------------------------------------------------------------------
  // Line stream
  // ---------------------------------------------------------------------------
  logic line_linear;

  always_comb begin
    line_linear = 1'b1;
    for (int i = 0; i < NUM_COEFFS; i++) begin
      if ($signed(
              pose_coord_line.hom[i]
          ) != $signed(
              line_receive_entry.first[i]
          ) + $signed(
              LCOEFF_W'(pose_coord_line.line_in_band)
          ) * $signed(
              LCOEFF_W'($signed(line_receive_entry.diff[i]))
          )) begin
        line_linear = 1'b0;
      end
    end
  end

  a_line_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    pose_coord_line_valid && !coord_pose_line_ready |=> pose_coord_line_valid);

  a_line_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    pose_coord_line_valid && !coord_pose_line_ready |=> pose_coord_line == $past(
      pose_coord_line
  ));

  a_line_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    pose_coord_line_valid |-> (line_receive_open ?
      (5'(pose_coord_line.line_in_band) == line_receive_entry.received) &&
      (pose_coord_line.job == line_receive_entry.job) :
      (pose_coord_line.line_in_band == '0)));

  // Lines 2 to 15 are rebuilt from line 0 and the step, so they must lie on it
  a_line_linear :
  assert property (@(posedge clk) disable iff (!rst_n)
    pose_coord_line_valid && line_receive_open && (line_receive_entry.received >= 5'd2) |->
      line_linear);

  // ---------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------
  a_cell_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) setup_cell_push |-> cell_push_ready);

  // The setup counts full slots as room taken, which holds only while the
  // full slots form one run ending just behind the write pointer
  logic [CELL_SLOTS-1:0] cell_run;

  always_comb begin
    int used;
    int slot;
    used = 0;
    for (int e = 0; e < CELL_SLOTS; e++) begin
      used += int'(cell_full[e]);
    end
    cell_run = '0;
    slot = int'(cell_write);
    for (int k = 0; k < CELL_SLOTS; k++) begin
      slot = (slot == 0) ? CELL_SLOTS - 1 : slot - 1;
      if ((k < used) && (slot < CELL_SLOTS)) begin
        cell_run[slot] = 1'b1;
      end
    end
  end

  a_cell_queue_run :
  assert property (@(posedge clk) disable iff (!rst_n) cell_full == cell_run);

  // The U and V steppers load a cell that the W side has loaded, not a free
  // or dropped one
  a_cell_uv_live :
  assert property (@(posedge clk) disable iff (!rst_n) uv_cell_load |-> uv_cell_live);

  a_cell_w_pop :
  assert property (@(posedge clk) disable iff (!rst_n) w_cell_pop |-> w_cell_valid);

  a_xform_single :
  assert property (@(posedge clk) disable iff (!rst_n) xform_start |-> !xform_running);

  // ---------------------------------------------------------------------------
  // Mesh line request
  // ---------------------------------------------------------------------------
  a_read_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
    coord_mesh_rd_en && !coord_mesh_rd_trace |-> coord_mesh_line_valid && mesh_coord_ready);

  a_trace_read_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
    coord_mesh_rd_en && coord_mesh_rd_trace |->
      coord_mesh_trace_line_valid && mesh_coord_trace_ready);

  a_read_after_settle :
  assert property (@(posedge clk) disable iff (!rst_n)
    coord_mesh_rd_en && !coord_mesh_rd_trace |-> (coord_mesh_line == $past(
      coord_mesh_line
  )) && (coord_mesh_frame_tag == $past(
      coord_mesh_frame_tag
  )) && (coord_mesh_line == $past(
      coord_mesh_line, 2
  )) && (coord_mesh_frame_tag == $past(
      coord_mesh_frame_tag, 2
  )));

  // ---------------------------------------------------------------------------
  // Reciprocal error bound
  // ---------------------------------------------------------------------------
  // |R M - 2^54| < 2 M for a normalized 27-bit mantissa M and the 0.28
  // reciprocal R. Checked once every pipeline stage has been loaded since reset.
  localparam int unsigned FLUSH_W = $clog2(RECIP_LAT + 4);

  logic [FLUSH_W-1:0] flushed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flushed_q <= '0;
    end else if (advance && (flushed_q != FLUSH_W'(RECIP_LAT + 3))) begin
      flushed_q <= flushed_q + 1'b1;
    end
  end

  for (genvar d = 0; d < FOOTPRINTS; d++) begin : g_recip
    logic [26:0] mant_q  [RECIP_LAT];
    logic [55:0] product;
    logic [55:0] margin;

    always_ff @(posedge clk) begin
      if (advance) begin
        mant_q[0] <= recip_mant[d];
        for (int stage = 1; stage < RECIP_LAT; stage++) begin
          mant_q[stage] <= mant_q[stage-1];
        end
      end
    end

    assign product = 56'(mant_q[RECIP_LAT-1]) * 56'(recip_value[d]);
    assign margin  = 56'(mant_q[RECIP_LAT-1]) << 1;

    a_recip_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      (flushed_q == FLUSH_W'(RECIP_LAT + 3)) && recip_w_valid[d] |->
        (product < (56'(1) << 54) + margin) && (product + margin > (56'(1) << 54)));
  end

  // ---------------------------------------------------------------------------
  // Quotient estimate with left-out partial products
  // ---------------------------------------------------------------------------
  // The estimate is at most the exact product of its operands and less than
  // 2^29 below it.
  for (genvar e = 0; e < 2 * FOOTPRINTS; e++) begin : g_est
    logic signed [58:0] exact_q[EST_LAT];
    logic signed [58:0] shortfall;

    always_ff @(posedge clk) begin
      if (advance) begin
        exact_q[0] <= 59'($signed(est_top[e])) * 59'($signed({1'b0, recip_value[e/2]}));
        for (int stage = 1; stage < EST_LAT; stage++) begin
          exact_q[stage] <= exact_q[stage-1];
        end
      end
    end

    assign shortfall = exact_q[EST_LAT-1] - $signed(est_value[e]);

    a_est_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      (flushed_q == FLUSH_W'(RECIP_LAT + 3)) |->
        (shortfall >= 0) && (shortfall < (59'sd1 <<< 29)));
  end

  // ---------------------------------------------------------------------------
  // Midpoint test
  // ---------------------------------------------------------------------------
  // The carry-save pair must equal 2^21 U - (2k + 1) W modulo 2^81, and for a
  // candidate of an issued pair that is neither invalid nor saturated the
  // whole difference must lie strictly between -2W and 2W, so that bit 80 is
  // its sign. U reaches the candidate stage one divide stage, the estimate and
  // the candidate register after the sign-run stage. The datapath is not
  // reset, so after a reset its stages hold values of different pairs until
  // issued pairs reach them, and only the reset pipeline valid tells them
  // apart.
  localparam int unsigned U_LAG = 2 + EST_LAT;
  localparam int unsigned FULL_W = 110;

  for (genvar e = 0; e < 2 * FOOTPRINTS; e++) begin : g_mid
    logic        [      79:0] u_q       [U_LAG];
    logic        [      80:0] expect_q;
    logic signed [FULL_W-1:0] full_u;
    logic signed [FULL_W-1:0] full_w;
    logic signed [FULL_W-1:0] full_diff;
    logic        [      80:0] modular;
    logic        [      80:0] reduced;

    always_ff @(posedge clk) begin
      if (advance) begin
        u_q[0] <= (e % 2 == 0) ? mid_u_full[e/2] : mid_v_full[e/2];
        for (int stage = 1; stage < U_LAG; stage++) begin
          u_q[stage] <= u_q[stage-1];
        end
        expect_q <= modular;
      end
    end

    assign full_u = FULL_W'($signed(u_q[U_LAG-1]));
    assign full_w = FULL_W'($signed({1'b0, mid_w[e/2]}));
    assign full_diff = (full_u <<< 21) - (FULL_W'($signed(mid_k[e])) * 2 + 1) * full_w;
    assign modular = 81'({mid_low[e], 21'b0}) - 81'((FULL_W'($signed(
        mid_k[e]
    )) * 2 + 1) * FULL_W'($signed(
        {1'b0, mid_w[e/2]}
    )));
    assign reduced = mid_sum[e] + mid_carry[e];

    a_mid_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      (flushed_q == FLUSH_W'(RECIP_LAT + 3)) && mid_pair && mid_live[e] |->
        (full_diff < (full_w <<< 1)) && (full_diff > -(full_w <<< 1)));

    a_mid_low_bits :
    assert property (@(posedge clk) disable iff (!rst_n)
      (flushed_q == FLUSH_W'(RECIP_LAT + 3)) && mid_pair && mid_live[e] |->
        (81'(full_diff) == modular));

    a_mid_carry_save :
    assert property (@(posedge clk) disable iff (!rst_n)
      (flushed_q == FLUSH_W'(RECIP_LAT + 3)) |-> (reduced == expect_q));
  end

  a_line_valid_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    coord_mesh_line_valid |=> coord_mesh_line_valid);

endmodule

bind vgm_coord_gen vgm_coord_gen_checker u_coord_gen_checker (
  .clk(clk),
  .rst_n(rst_n),
  .pose_coord_line_valid(pose_coord_line_valid),
  .coord_pose_line_ready(coord_pose_line_ready),
  .pose_coord_line(pose_coord_line),
  .line_receive_open(u_lines.receive_open_q),
  .line_receive_entry(u_lines.entry[u_lines.receive_q]),
  .uv_cell_load(uv_cell_load),
  .uv_cell_live((32'(u_cells.uv_sel) < CELL_SLOTS) && u_cells.full_q[u_cells.uv_sel] &&
                !u_cells.dropped_q[u_cells.uv_sel]),
  .w_cell_pop(cell_pop),
  .w_cell_valid(cell_avail),
  .setup_cell_push(setup_cell_push),
  .cell_push_ready(cell_push_ready),
  .cell_full(u_cells.full_q),
  .cell_write(u_cells.write_q),
  .coord_mesh_line_valid(coord_mesh_line_valid),
  .coord_mesh_line(coord_mesh_line),
  .coord_mesh_frame_tag(coord_mesh_frame_tag),
  .mesh_coord_ready(mesh_coord_ready),
  .coord_mesh_rd_en(coord_mesh_rd_en),
  .coord_mesh_rd_trace(coord_mesh_rd_trace),
  .coord_mesh_trace_line_valid(coord_mesh_trace_line_valid),
  .mesh_coord_trace_ready(mesh_coord_trace_ready),
  .coord_cache_trace_valid(coord_cache_trace_valid),
  .cache_coord_trace_ready(cache_coord_trace_ready),
  .coord_cache_trace(coord_cache_trace),
  .trace_push(u_trace.push),
  .trace_push_ready(u_trace.out_push_ready),
  .trace_look_want(u_trace.look_want),
  .trace_flip_want(u_trace.flip_want),
  .trace_start_look(u_trace.start_look),
  .trace_start_flip(u_trace.start_flip),
  .trace_last_flip(u_trace.last_flip_q),
  .trace_flip_segment(coord_cache_trace_valid && coord_cache_trace.flip),
  .trace_flip_restart(coord_cache_trace.restart),
  .trace_flip_band_first(coord_cache_trace.line[LINE_IN_BAND_W-1:0] == '0),
  .coord_cache_valid(coord_cache_valid),
  .cache_coord_ready(cache_coord_ready),
  .coord_cache_pair(coord_cache_pair),
  .xform_start(u_setup.qpos_valid_q),
  .xform_running(u_setup.xform_running_q),
  .advance(advance),
  .recip_w_valid({
    g_div_pixel[1].g_div_chan[2].u_divide.valid_r,
    g_div_pixel[1].g_div_chan[1].u_divide.valid_r,
    g_div_pixel[1].g_div_chan[0].u_divide.valid_r,
    g_div_pixel[0].g_div_chan[2].u_divide.valid_r,
    g_div_pixel[0].g_div_chan[1].u_divide.valid_r,
    g_div_pixel[0].g_div_chan[0].u_divide.valid_r
  }),
  .recip_mant({
    g_div_pixel[1].g_div_chan[2].u_divide.mant2_q,
    g_div_pixel[1].g_div_chan[1].u_divide.mant2_q,
    g_div_pixel[1].g_div_chan[0].u_divide.mant2_q,
    g_div_pixel[0].g_div_chan[2].u_divide.mant2_q,
    g_div_pixel[0].g_div_chan[1].u_divide.mant2_q,
    g_div_pixel[0].g_div_chan[0].u_divide.mant2_q
  }),
  .recip_value({
    g_div_pixel[1].g_div_chan[2].u_divide.recip,
    g_div_pixel[1].g_div_chan[1].u_divide.recip,
    g_div_pixel[1].g_div_chan[0].u_divide.recip,
    g_div_pixel[0].g_div_chan[2].u_divide.recip,
    g_div_pixel[0].g_div_chan[1].u_divide.recip,
    g_div_pixel[0].g_div_chan[0].u_divide.recip
  }),
  .est_top({
    g_div_pixel[1].g_div_chan[2].u_divide.top_v_r,
    g_div_pixel[1].g_div_chan[2].u_divide.top_u_r,
    g_div_pixel[1].g_div_chan[1].u_divide.top_v_r,
    g_div_pixel[1].g_div_chan[1].u_divide.top_u_r,
    g_div_pixel[1].g_div_chan[0].u_divide.top_v_r,
    g_div_pixel[1].g_div_chan[0].u_divide.top_u_r,
    g_div_pixel[0].g_div_chan[2].u_divide.top_v_r,
    g_div_pixel[0].g_div_chan[2].u_divide.top_u_r,
    g_div_pixel[0].g_div_chan[1].u_divide.top_v_r,
    g_div_pixel[0].g_div_chan[1].u_divide.top_u_r,
    g_div_pixel[0].g_div_chan[0].u_divide.top_v_r,
    g_div_pixel[0].g_div_chan[0].u_divide.top_u_r
  }),
  .est_value({
    g_div_pixel[1].g_div_chan[2].u_divide.est_v,
    g_div_pixel[1].g_div_chan[2].u_divide.est_u,
    g_div_pixel[1].g_div_chan[1].u_divide.est_v,
    g_div_pixel[1].g_div_chan[1].u_divide.est_u,
    g_div_pixel[1].g_div_chan[0].u_divide.est_v,
    g_div_pixel[1].g_div_chan[0].u_divide.est_u,
    g_div_pixel[0].g_div_chan[2].u_divide.est_v,
    g_div_pixel[0].g_div_chan[2].u_divide.est_u,
    g_div_pixel[0].g_div_chan[1].u_divide.est_v,
    g_div_pixel[0].g_div_chan[1].u_divide.est_u,
    g_div_pixel[0].g_div_chan[0].u_divide.est_v,
    g_div_pixel[0].g_div_chan[0].u_divide.est_u
  }),
  .mid_u_full({
    g_div_pixel[1].g_div_chan[2].u_divide.u1_q,
    g_div_pixel[1].g_div_chan[1].u_divide.u1_q,
    g_div_pixel[1].g_div_chan[0].u_divide.u1_q,
    g_div_pixel[0].g_div_chan[2].u_divide.u1_q,
    g_div_pixel[0].g_div_chan[1].u_divide.u1_q,
    g_div_pixel[0].g_div_chan[0].u_divide.u1_q
  }),
  .mid_v_full({
    g_div_pixel[1].g_div_chan[2].u_divide.v1_q,
    g_div_pixel[1].g_div_chan[1].u_divide.v1_q,
    g_div_pixel[1].g_div_chan[0].u_divide.v1_q,
    g_div_pixel[0].g_div_chan[2].u_divide.v1_q,
    g_div_pixel[0].g_div_chan[1].u_divide.v1_q,
    g_div_pixel[0].g_div_chan[0].u_divide.v1_q
  }),
  .mid_w({
    g_div_pixel[1].g_div_chan[2].u_divide.w_k_q,
    g_div_pixel[1].g_div_chan[1].u_divide.w_k_q,
    g_div_pixel[1].g_div_chan[0].u_divide.w_k_q,
    g_div_pixel[0].g_div_chan[2].u_divide.w_k_q,
    g_div_pixel[0].g_div_chan[1].u_divide.w_k_q,
    g_div_pixel[0].g_div_chan[0].u_divide.w_k_q
  }),
  .mid_pair(pipe_valid_q[PIPE_LEN-vgm_coord_pkg::ROUND_LAT]),
  .mid_live({
    g_div_pixel[1].g_div_chan[2].u_divide.u_round_v.cand_k_q.valid && !g_div_pixel[1].g_div_chan[2].u_divide.u_round_v.cand_k_q.sat_high && !g_div_pixel[1].g_div_chan[2].u_divide.u_round_v.cand_k_q.sat_low,
    g_div_pixel[1].g_div_chan[2].u_divide.u_round_u.cand_k_q.valid && !g_div_pixel[1].g_div_chan[2].u_divide.u_round_u.cand_k_q.sat_high && !g_div_pixel[1].g_div_chan[2].u_divide.u_round_u.cand_k_q.sat_low,
    g_div_pixel[1].g_div_chan[1].u_divide.u_round_v.cand_k_q.valid && !g_div_pixel[1].g_div_chan[1].u_divide.u_round_v.cand_k_q.sat_high && !g_div_pixel[1].g_div_chan[1].u_divide.u_round_v.cand_k_q.sat_low,
    g_div_pixel[1].g_div_chan[1].u_divide.u_round_u.cand_k_q.valid && !g_div_pixel[1].g_div_chan[1].u_divide.u_round_u.cand_k_q.sat_high && !g_div_pixel[1].g_div_chan[1].u_divide.u_round_u.cand_k_q.sat_low,
    g_div_pixel[1].g_div_chan[0].u_divide.u_round_v.cand_k_q.valid && !g_div_pixel[1].g_div_chan[0].u_divide.u_round_v.cand_k_q.sat_high && !g_div_pixel[1].g_div_chan[0].u_divide.u_round_v.cand_k_q.sat_low,
    g_div_pixel[1].g_div_chan[0].u_divide.u_round_u.cand_k_q.valid && !g_div_pixel[1].g_div_chan[0].u_divide.u_round_u.cand_k_q.sat_high && !g_div_pixel[1].g_div_chan[0].u_divide.u_round_u.cand_k_q.sat_low,
    g_div_pixel[0].g_div_chan[2].u_divide.u_round_v.cand_k_q.valid && !g_div_pixel[0].g_div_chan[2].u_divide.u_round_v.cand_k_q.sat_high && !g_div_pixel[0].g_div_chan[2].u_divide.u_round_v.cand_k_q.sat_low,
    g_div_pixel[0].g_div_chan[2].u_divide.u_round_u.cand_k_q.valid && !g_div_pixel[0].g_div_chan[2].u_divide.u_round_u.cand_k_q.sat_high && !g_div_pixel[0].g_div_chan[2].u_divide.u_round_u.cand_k_q.sat_low,
    g_div_pixel[0].g_div_chan[1].u_divide.u_round_v.cand_k_q.valid && !g_div_pixel[0].g_div_chan[1].u_divide.u_round_v.cand_k_q.sat_high && !g_div_pixel[0].g_div_chan[1].u_divide.u_round_v.cand_k_q.sat_low,
    g_div_pixel[0].g_div_chan[1].u_divide.u_round_u.cand_k_q.valid && !g_div_pixel[0].g_div_chan[1].u_divide.u_round_u.cand_k_q.sat_high && !g_div_pixel[0].g_div_chan[1].u_divide.u_round_u.cand_k_q.sat_low,
    g_div_pixel[0].g_div_chan[0].u_divide.u_round_v.cand_k_q.valid && !g_div_pixel[0].g_div_chan[0].u_divide.u_round_v.cand_k_q.sat_high && !g_div_pixel[0].g_div_chan[0].u_divide.u_round_v.cand_k_q.sat_low,
    g_div_pixel[0].g_div_chan[0].u_divide.u_round_u.cand_k_q.valid && !g_div_pixel[0].g_div_chan[0].u_divide.u_round_u.cand_k_q.sat_high && !g_div_pixel[0].g_div_chan[0].u_divide.u_round_u.cand_k_q.sat_low
  }),
  .mid_k({
    g_div_pixel[1].g_div_chan[2].u_divide.u_round_v.cand_k_q.k,
    g_div_pixel[1].g_div_chan[2].u_divide.u_round_u.cand_k_q.k,
    g_div_pixel[1].g_div_chan[1].u_divide.u_round_v.cand_k_q.k,
    g_div_pixel[1].g_div_chan[1].u_divide.u_round_u.cand_k_q.k,
    g_div_pixel[1].g_div_chan[0].u_divide.u_round_v.cand_k_q.k,
    g_div_pixel[1].g_div_chan[0].u_divide.u_round_u.cand_k_q.k,
    g_div_pixel[0].g_div_chan[2].u_divide.u_round_v.cand_k_q.k,
    g_div_pixel[0].g_div_chan[2].u_divide.u_round_u.cand_k_q.k,
    g_div_pixel[0].g_div_chan[1].u_divide.u_round_v.cand_k_q.k,
    g_div_pixel[0].g_div_chan[1].u_divide.u_round_u.cand_k_q.k,
    g_div_pixel[0].g_div_chan[0].u_divide.u_round_v.cand_k_q.k,
    g_div_pixel[0].g_div_chan[0].u_divide.u_round_u.cand_k_q.k
  }),
  .mid_low({
    g_div_pixel[1].g_div_chan[2].u_divide.u_round_v.low_k_q,
    g_div_pixel[1].g_div_chan[2].u_divide.u_round_u.low_k_q,
    g_div_pixel[1].g_div_chan[1].u_divide.u_round_v.low_k_q,
    g_div_pixel[1].g_div_chan[1].u_divide.u_round_u.low_k_q,
    g_div_pixel[1].g_div_chan[0].u_divide.u_round_v.low_k_q,
    g_div_pixel[1].g_div_chan[0].u_divide.u_round_u.low_k_q,
    g_div_pixel[0].g_div_chan[2].u_divide.u_round_v.low_k_q,
    g_div_pixel[0].g_div_chan[2].u_divide.u_round_u.low_k_q,
    g_div_pixel[0].g_div_chan[1].u_divide.u_round_v.low_k_q,
    g_div_pixel[0].g_div_chan[1].u_divide.u_round_u.low_k_q,
    g_div_pixel[0].g_div_chan[0].u_divide.u_round_v.low_k_q,
    g_div_pixel[0].g_div_chan[0].u_divide.u_round_u.low_k_q
  }),
  .mid_sum({
    g_div_pixel[1].g_div_chan[2].u_divide.u_round_v.sum_c_q,
    g_div_pixel[1].g_div_chan[2].u_divide.u_round_u.sum_c_q,
    g_div_pixel[1].g_div_chan[1].u_divide.u_round_v.sum_c_q,
    g_div_pixel[1].g_div_chan[1].u_divide.u_round_u.sum_c_q,
    g_div_pixel[1].g_div_chan[0].u_divide.u_round_v.sum_c_q,
    g_div_pixel[1].g_div_chan[0].u_divide.u_round_u.sum_c_q,
    g_div_pixel[0].g_div_chan[2].u_divide.u_round_v.sum_c_q,
    g_div_pixel[0].g_div_chan[2].u_divide.u_round_u.sum_c_q,
    g_div_pixel[0].g_div_chan[1].u_divide.u_round_v.sum_c_q,
    g_div_pixel[0].g_div_chan[1].u_divide.u_round_u.sum_c_q,
    g_div_pixel[0].g_div_chan[0].u_divide.u_round_v.sum_c_q,
    g_div_pixel[0].g_div_chan[0].u_divide.u_round_u.sum_c_q
  }),
  .mid_carry({
    g_div_pixel[1].g_div_chan[2].u_divide.u_round_v.carry_c_q,
    g_div_pixel[1].g_div_chan[2].u_divide.u_round_u.carry_c_q,
    g_div_pixel[1].g_div_chan[1].u_divide.u_round_v.carry_c_q,
    g_div_pixel[1].g_div_chan[1].u_divide.u_round_u.carry_c_q,
    g_div_pixel[1].g_div_chan[0].u_divide.u_round_v.carry_c_q,
    g_div_pixel[1].g_div_chan[0].u_divide.u_round_u.carry_c_q,
    g_div_pixel[0].g_div_chan[2].u_divide.u_round_v.carry_c_q,
    g_div_pixel[0].g_div_chan[2].u_divide.u_round_u.carry_c_q,
    g_div_pixel[0].g_div_chan[1].u_divide.u_round_v.carry_c_q,
    g_div_pixel[0].g_div_chan[1].u_divide.u_round_u.carry_c_q,
    g_div_pixel[0].g_div_chan[0].u_divide.u_round_v.carry_c_q,
    g_div_pixel[0].g_div_chan[0].u_divide.u_round_u.carry_c_q
  })
);

// =============================================================================
// vgm_packer_checker.sv : panel stream and encoder read assertions
// =============================================================================
module vgm_packer_checker
  import vgm_pkg::*;
#(
  parameter  int unsigned RUN_DEPTH   = 8,
  localparam int unsigned RUN_COUNT_W = $clog2(RUN_DEPTH + 1)
) (
  input logic                   clk,
  input logic                   rst_n,
  input logic                   lb_pack_line_valid,
  input logic                   lb_pack_copy,
  input logic                   in_push,
  input logic                   in_join,
  input logic                   in_drop,
  input logic                   in_overflow,
  input logic                   in_full,
  input logic                   drop_q,
  input logic [RUN_COUNT_W-1:0] run_count,
  input logic                   pack_regs_frame_dropped,
  input logic                   out_push_valid,
  input logic                   out_push_ready,
  input logic [ NUM_SLICES-1:0] enc_pack_chunk_avail,
  input logic [ NUM_SLICES-1:0] pack_enc_rd_en,
  input logic [ NUM_SLICES-1:0] pack_enc_chunk_pop,
  input logic                   m_axis_tvalid,
  input logic                   m_axis_tready,
  input logic [AXIS_DATA_W-1:0] m_axis_tdata,
  input logic [AXIS_KEEP_W-1:0] m_axis_tkeep,
  input logic                   m_axis_tlast,
  input logic [AXIS_USER_W-1:0] m_axis_tuser
);

  // First beat of a chunk follows reset or a TLAST transfer
  logic chunk_start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_start_q <= 1'b1;
    end else if (m_axis_tvalid && m_axis_tready) begin
      chunk_start_q <= m_axis_tlast;
    end
  end

  // ---------------------------------------------------------------------------
  // Stream rules
  // ---------------------------------------------------------------------------
  a_no_tvalid_in_reset :
  assert property (@(posedge clk) disable iff (rst_n) !m_axis_tvalid);

  a_stream_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tkeep
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tuser
  ));

  a_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !m_axis_tlast |-> (m_axis_tkeep == '1));

  a_keep_low_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && m_axis_tlast |-> (m_axis_tkeep != '0) &&
    ((m_axis_tkeep & (m_axis_tkeep + 1'b1)) == '0));

  a_tuser_first_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !chunk_start_q |-> (m_axis_tuser == '0));

  // ---------------------------------------------------------------------------
  // Queues and encoder reads
  // ---------------------------------------------------------------------------
  // Every line is queued, joins the tail run or belongs to a dropped frame.
  a_line_placed :
  assert property (@(posedge clk) disable iff (!rst_n) lb_pack_line_valid |-> $onehot(
      {in_push, in_join, in_drop, in_overflow}
  ));

  // The line buffer codes a line only while an entry is free.
  a_coded_line_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    lb_pack_line_valid && !lb_pack_copy |-> in_push || in_join);

  a_overflow_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) in_overflow |-> in_full);

  a_run_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) run_count <= RUN_COUNT_W'(RUN_DEPTH));

  a_drop_after_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) pack_regs_frame_dropped |-> $past(
      in_overflow
  ));

  a_drop_only_copies :
  assert property (@(posedge clk) disable iff (!rst_n) in_drop |-> drop_q);

  a_out_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) out_push_valid |-> out_push_ready);

  a_read_available :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pack_enc_rd_en & ~enc_pack_chunk_avail) == '0);

  a_one_reader :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      pack_enc_rd_en
  ) && $onehot0(
      pack_enc_chunk_pop
  ));

  a_pop_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 ((pack_enc_chunk_pop & ~$past(
      pack_enc_rd_en
  )) == '0));

endmodule

bind vgm_packer vgm_packer_checker #(
  .RUN_DEPTH(RUN_DEPTH)
) u_packer_checker (
  .clk                    (clk),
  .rst_n                  (rst_n),
  .lb_pack_line_valid     (lb_pack_line_valid),
  .lb_pack_copy           (lb_pack_line.copy_above),
  .in_push                (in_push),
  .in_join                (in_join),
  .in_drop                (in_drop),
  .in_overflow            (in_overflow),
  .in_full                (in_full),
  .drop_q                 (drop_q),
  .run_count              (run_count_q),
  .pack_regs_frame_dropped(pack_regs_frame_dropped),
  .out_push_valid         (out_push_valid),
  .out_push_ready         (out_push_ready),
  .enc_pack_chunk_avail   (enc_pack_chunk_avail),
  .pack_enc_rd_en         (pack_enc_rd_en),
  .pack_enc_chunk_pop     (pack_enc_chunk_pop),
  .m_axis_tvalid          (m_axis_tvalid),
  .m_axis_tready          (m_axis_tready),
  .m_axis_tdata           (m_axis_tdata),
  .m_axis_tkeep           (m_axis_tkeep),
  .m_axis_tlast           (m_axis_tlast),
  .m_axis_tuser           (m_axis_tuser)
);

// =============================================================================
// vgm_line_buffer_checker.sv : line-buffer half, bank and stream assertions
// =============================================================================
module vgm_line_buffer_checker
  import vgm_pkg::*;
#(
  parameter int unsigned NUM_HALVES   = 2,
  parameter int unsigned NUM_BANKS    = 4,
  parameter int unsigned PAIR_INDEX_W = 11
) (
  input logic                                            clk,
  input logic                                            rst_n,
  input logic                                            filter_lb_valid,
  input logic                                            lb_filter_ready,
  input pixel_pair_t                                     filter_lb_pair,
  input logic        [            1:0]                   filter_lb_poison,
  input logic                                            in_write,
  input logic                                            in_half,
  input logic                                            timing_lb_slot_valid,
  input logic                                            slot_half,
  input logic        [EPOCH_TAG_W-1:0]                   slot_epoch,
  input logic                                            timing_lb_vblank,
  input logic                                            lb_enc_line_valid,
  input line_cmd_t                                       lb_enc_line,
  input logic                                            lb_pack_line_valid,
  input line_cmd_t                                       lb_pack_line,
  input logic        [ NUM_SLICES-1:0]                   lb_enc_pix_valid,
  input logic                                            lb_coord_abort,
  input logic                                            lb_regs_miss,
  input logic        [     LINE_W-1:0]                   lb_regs_poisoned,
  input logic        [ NUM_HALVES-1:0][   NUM_BANKS-1:0] bank_we,
  input logic        [ NUM_HALVES-1:0][   NUM_BANKS-1:0] bank_re,
  input logic                                            stream_active,
  input logic                                            stream_half,
  input logic                                            slot_coded,
  input logic        [ NUM_HALVES-1:0][PAIR_INDEX_W-1:0] half_count,
  input logic        [ NUM_HALVES-1:0][ EPOCH_TAG_W-1:0] half_epoch,
  input logic                                            frame_known,
  input logic        [FRAME_TAG_W-1:0]                   slot_tag,
  input logic        [FRAME_TAG_W-1:0]                   next_tag
);

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (rst_n)
    !lb_filter_ready && !lb_enc_line_valid && !lb_pack_line_valid && (lb_enc_pix_valid == '0) &&
    !lb_coord_abort && !lb_regs_miss && (lb_regs_poisoned == '0));

  // ---------------------------------------------------------------------------
  // Pair handshake, held by the filter until taken
  // ---------------------------------------------------------------------------
  a_pair_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    filter_lb_valid && !lb_filter_ready |=> filter_lb_valid && $stable(
      filter_lb_pair
  ));

  // A pair of neither the slotted frame nor the next one is taken at once.
  a_older_frame_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    filter_lb_valid && frame_known && !timing_lb_slot_valid && !timing_lb_vblank &&
    (filter_lb_pair.tag.frame_tag != slot_tag) && (filter_lb_pair.tag.frame_tag != next_tag)
    |-> lb_filter_ready);

  // ---------------------------------------------------------------------------
  // Halves: one writer and one reader, never on the same half
  // ---------------------------------------------------------------------------
  for (genvar h = 0; h < NUM_HALVES; h++) begin : g_half
    a_bank_one_access :
    assert property (@(posedge clk) disable iff (!rst_n) (bank_we[h] & bank_re[h]) == '0);

    a_no_write_while_read :
    assert property (@(posedge clk) disable iff (!rst_n)
      stream_active && (stream_half == 1'(h)) |-> (bank_we[h] == '0));

    a_one_read_per_cycle :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_re[h]));

    a_count_bound :
    assert property (@(posedge clk) disable iff (!rst_n) half_count[h] <= PAIR_INDEX_W'(1080));
  end

  a_one_write_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_we));

  // ---------------------------------------------------------------------------
  // Slots and streams
  // ---------------------------------------------------------------------------
  a_stream_done_by_slot :
  assert property (@(posedge clk) disable iff (!rst_n) timing_lb_slot_valid |-> !stream_active);

  a_slot_not_in_blank :
  assert property (@(posedge clk) disable iff (!rst_n) !(timing_lb_slot_valid && timing_lb_vblank));

  a_coded_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
    timing_lb_slot_valid && slot_coded |->
    (half_epoch[slot_half] == slot_epoch));

  a_line_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    timing_lb_slot_valid |=> lb_enc_line_valid && lb_pack_line_valid && (lb_enc_line == lb_pack_line));

  a_line_only_after_slot :
  assert property (@(posedge clk) disable iff (!rst_n) lb_enc_line_valid |-> $past(
      timing_lb_slot_valid
  ));

  a_miss_is_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
    lb_enc_line_valid |-> (lb_regs_miss == lb_enc_line.copy_above) &&
                          (lb_coord_abort == lb_enc_line.copy_above));

  // ---------------------------------------------------------------------------
  // Poisoned pixels per half
  // ---------------------------------------------------------------------------
  // The model counts the poisoned pixels written into each half since it
  // was last empty. Only a line sent at its slot reports its count.
  logic [NUM_HALVES-1:0][LINE_W-1:0] poison_model_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poison_model_q <= '0;
    end else begin
      for (int h = 0; h < NUM_HALVES; h++) begin
        logic [LINE_W-1:0] base;
        base = (half_count[h] == '0) ? '0 : poison_model_q[h];
        if (in_write && (in_half == 1'(h))) begin
          poison_model_q[h] <= base + LINE_W'(filter_lb_poison[0]) + LINE_W'(filter_lb_poison[1]);
        end else begin
          poison_model_q[h] <= base;
        end
      end
    end
  end

  logic [LINE_W-1:0] slot_poison_model;

  assign slot_poison_model = poison_model_q[slot_half];

  a_poison_sent_line :
  assert property (@(posedge clk) disable iff (!rst_n)
    timing_lb_slot_valid && slot_coded |=> (lb_regs_poisoned == $past(
      slot_poison_model
  )));

  a_poison_only_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
    (lb_regs_poisoned != '0) |-> (lb_enc_line_valid && !lb_enc_line.copy_above));

  // At most two per pair, checked after each write because the model
  // clears a half one cycle after it opens
  for (genvar h = 0; h < NUM_HALVES; h++) begin : g_poison
    a_poison_per_pair :
    assert property (@(posedge clk) disable iff (!rst_n)
      in_write && (in_half == 1'(h)) |=> (32'(poison_model_q[h]) <= 2 * 32'(half_count[h])));
  end

  a_pixel_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
    (lb_enc_pix_valid != '0) |=> (lb_enc_pix_valid == '0));

endmodule

bind vgm_line_buffer vgm_line_buffer_checker #(
  .NUM_HALVES  (NUM_HALVES),
  .NUM_BANKS   (NUM_BANKS),
  .PAIR_INDEX_W(PAIR_INDEX_W)
) u_line_buffer_checker (
  .clk                 (clk),
  .rst_n               (rst_n),
  .filter_lb_valid     (filter_lb_valid),
  .lb_filter_ready     (lb_filter_ready),
  .filter_lb_pair      (filter_lb_pair),
  .filter_lb_poison    (filter_lb_poison),
  .in_write            (in_write),
  .in_half             (in_half),
  .timing_lb_slot_valid(timing_lb_slot_valid),
  .slot_half           (timing_lb_slot.line[0]),
  .slot_epoch          (timing_lb_slot.epoch),
  .timing_lb_vblank    (timing_lb_vblank),
  .lb_enc_line_valid   (lb_enc_line_valid),
  .lb_enc_line         (lb_enc_line),
  .lb_pack_line_valid  (lb_pack_line_valid),
  .lb_pack_line        (lb_pack_line),
  .lb_enc_pix_valid    (lb_enc_pix_valid),
  .lb_coord_abort      (lb_coord_abort),
  .lb_regs_miss        (lb_regs_miss),
  .lb_regs_poisoned    (lb_regs_poisoned),
  .bank_we             (bank_we),
  .bank_re             (bank_re),
  .stream_active       (stream_active_q),
  .stream_half         (stream_half_q),
  .slot_coded          (slot_coded),
  .half_count          (half_count_q),
  .half_epoch          (half_epoch_q),
  .frame_known         (frame_known_q),
  .slot_tag            (slot_tag_q),
  .next_tag            (next_tag_q)
);

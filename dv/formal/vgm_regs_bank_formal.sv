// =============================================================================
// vgm_regs_bank_formal.sv : commit atomicity of the register banks
// =============================================================================
module vgm_regs_bank_formal
  import vgm_pkg::*;
#(
  parameter int unsigned BANK_W     = 3,
  parameter int unsigned ENABLE_BIT = 0
) (
  input logic                            clk,
  input logic [NUM_EYES-1:0][BANK_W-1:0] regs_bank_shadow,
  input logic                            regs_bank_commit,
  input logic [NUM_EYES-1:0]             eye_bank_rollover
);

  localparam logic [NUM_EYES-1:0][BANK_W-1:0] BANK_RESET = '0;

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  logic                               rst_n;
  logic                               reject;
  logic                               pending;
  logic                               done;
  logic [           31:0]             epoch;
  logic [   NUM_EYES-1:0][BANK_W-1:0] next;
  logic [EPOCH_TAG_W-1:0]             epoch_tag;

  vgm_regs_bank #(
    .BANK_W    (BANK_W),
    .ENABLE_BIT(ENABLE_BIT),
    .BANK_RESET(BANK_RESET)
  ) dut (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .regs_bank_shadow       (regs_bank_shadow),
    .regs_bank_commit       (regs_bank_commit),
    .eye_bank_rollover      (eye_bank_rollover),
    .bank_regs_reject       (reject),
    .bank_regs_pending      (pending),
    .bank_regs_done         (done),
    .bank_regs_epoch        (epoch),
    .bank_regs_active_enable(),
    .bank_eye_next          (next),
    .bank_eye_epoch         (epoch_tag)
  );

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  assign rst_n = !init_q;

  // ---------------------------------------------------------------------------
  // Record of the commits
  // ---------------------------------------------------------------------------
  // The bank of the last accepted COMMIT, the eyes that took it and the count
  // of commits that both eyes took. A disabled eye takes a commit in its own
  // cycle, an enabled one at its first rollover after that cycle.
  logic                            record_pending_q;
  logic [NUM_EYES-1:0]             record_taken_q;
  logic [NUM_EYES-1:0][BANK_W-1:0] record_bank_q;
  logic [NUM_EYES-1:0][BANK_W-1:0] record_active_q;
  logic [        31:0]             record_epoch_q;
  logic [NUM_EYES-1:0]             record_take;
  logic [NUM_EYES-1:0]             record_taken_after;
  logic                            record_accept;

  assign record_accept = regs_bank_commit && !record_pending_q;

  always_comb begin
    for (int e = 0; e < NUM_EYES; e++) begin
      record_take[e] = record_accept ? !record_active_q[e][ENABLE_BIT] :
                       (record_pending_q && !record_taken_q[e] && eye_bank_rollover[e]);
    end
    record_taken_after = (record_accept ? '0 : record_taken_q) | record_take;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_pending_q <= 1'b0;
      record_taken_q   <= '0;
      record_bank_q    <= BANK_RESET;
      record_active_q  <= BANK_RESET;
      record_epoch_q   <= '0;
    end else begin
      if (record_accept) begin
        record_bank_q <= regs_bank_shadow;
      end
      for (int e = 0; e < NUM_EYES; e++) begin
        if (record_take[e]) begin
          record_active_q[e] <= record_accept ? regs_bank_shadow[e] : record_bank_q[e];
        end
      end
      if (record_accept || record_pending_q) begin
        record_pending_q <= !(&record_taken_after);
        record_taken_q   <= (&record_taken_after) ? '0 : record_taken_after;
        if (&record_taken_after) begin
          record_epoch_q <= record_epoch_q + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      for (int e = 0; e < NUM_EYES; e++) begin
        // every eye's active bank is the whole bank of one commit
        assert (dut.active_q[e] == record_active_q[e]);

        // an eye sees the bank it will take at its next rollover
        assert (next[e] == ((record_pending_q && !record_taken_q[e]) ? record_bank_q[e] :
                                                                        record_active_q[e]));
      end

      // EPOCH counts the commits both eyes took
      assert (epoch == record_epoch_q);
      assert (epoch_tag == EPOCH_TAG_W'(record_epoch_q + 32'(record_pending_q)));
      assert (done == ((record_accept || record_pending_q) && (&record_taken_after)));

      // a COMMIT that meets a pending one is refused
      assert (pending == record_pending_q);
      assert (reject == (regs_bank_commit && record_pending_q));

`ifndef HEADLINE
      // induction invariants
      if (record_pending_q) begin
        assert (dut.taken_q == record_taken_q);
        assert (dut.pending_bank_q == record_bank_q);
      end else begin
        assert (dut.taken_q == '0);
      end
`endif
    end
  end

endmodule

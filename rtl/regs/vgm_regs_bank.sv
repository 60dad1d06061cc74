// =============================================================================
// vgm_regs_bank.sv : pending and active banks, commit and epoch sequencer
// =============================================================================
module vgm_regs_bank
  import vgm_pkg::*;
#(
  parameter int unsigned                            BANK_W     = 8,
  parameter int unsigned                            ENABLE_BIT = 0,
  parameter logic        [NUM_EYES-1:0][BANK_W-1:0] BANK_RESET = '0
) (
  input  logic                               clk,
  input  logic                               rst_n,
  input  logic [   NUM_EYES-1:0][BANK_W-1:0] regs_bank_shadow,
  input  logic                               regs_bank_commit,
  input  logic [   NUM_EYES-1:0]             eye_bank_rollover,
  output logic                               bank_regs_reject,
  output logic                               bank_regs_pending,
  output logic                               bank_regs_done,
  output logic [           31:0]             bank_regs_epoch,
  output logic [   NUM_EYES-1:0]             bank_regs_active_enable,
  output logic [   NUM_EYES-1:0][BANK_W-1:0] bank_eye_next,
  output logic [EPOCH_TAG_W-1:0]             bank_eye_epoch
);

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic                            pending_q;
  logic [NUM_EYES-1:0]             taken_q;
  logic [NUM_EYES-1:0][BANK_W-1:0] pending_bank_q;
  logic [NUM_EYES-1:0][BANK_W-1:0] active_q;
  logic [        31:0]             epoch_q;

  logic                            commit_take;
  logic [NUM_EYES-1:0]             eye_enabled;
  logic [NUM_EYES-1:0]             take_at_commit;
  logic [NUM_EYES-1:0]             take_at_rollover;
  logic [NUM_EYES-1:0]             taken_after;
  logic                            applied;

  // ---------------------------------------------------------------------------
  // Take decisions
  // ---------------------------------------------------------------------------
  // A COMMIT that meets a pending one is refused and leaves every bank alone.
  assign bank_regs_reject = regs_bank_commit && pending_q;
  assign commit_take      = regs_bank_commit && !pending_q;

  always_comb begin
    for (int e = 0; e < NUM_EYES; e++) begin
      eye_enabled[e]      = active_q[e][ENABLE_BIT];
      take_at_commit[e]   = commit_take && !eye_enabled[e];
      take_at_rollover[e] = pending_q && !taken_q[e] && eye_bank_rollover[e];
    end
  end

  assign taken_after = taken_q | take_at_rollover;
  assign applied     = (commit_take && (&take_at_commit)) || (pending_q && (&taken_after));

  // ---------------------------------------------------------------------------
  // Banks and sequencer
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q      <= 1'b0;
      taken_q        <= '0;
      pending_bank_q <= BANK_RESET;
      active_q       <= BANK_RESET;
      epoch_q        <= '0;
    end else begin
      if (commit_take) begin
        pending_q      <= !(&take_at_commit);
        taken_q        <= (&take_at_commit) ? '0 : take_at_commit;
        pending_bank_q <= regs_bank_shadow;
      end else if (pending_q) begin
        pending_q <= !(&taken_after);
        taken_q   <= (&taken_after) ? '0 : taken_after;
      end

      for (int e = 0; e < NUM_EYES; e++) begin
        if (take_at_commit[e]) begin
          active_q[e] <= regs_bank_shadow[e];
        end else if (take_at_rollover[e]) begin
          active_q[e] <= pending_bank_q[e];
        end
      end

      if (applied) begin
        epoch_q <= epoch_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  // An eye still waiting sees the pending bank, which it takes for the frame
  // that its next rollover starts.
  always_comb begin
    for (int e = 0; e < NUM_EYES; e++) begin
      bank_eye_next[e] = (pending_q && !taken_q[e]) ? pending_bank_q[e] : active_q[e];
    end
  end

  assign bank_eye_epoch    = epoch_q[EPOCH_TAG_W-1:0] + EPOCH_TAG_W'(pending_q);
  assign bank_regs_pending = pending_q;
  assign bank_regs_done    = applied;
  assign bank_regs_epoch   = epoch_q;

  assign bank_regs_active_enable = eye_enabled;

endmodule

// =============================================================================
// vgm_pose_table.sv : one eye's pose entries and band selection
// =============================================================================
module vgm_pose_table
  import vgm_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     pose_table_write,
    input  logic        [BAND_W-1:0] pose_table_band,
    input  homography_t              pose_table_hom,
    input  logic                     pose_table_flush,
    input  logic                     pose_table_issue,
    input  logic        [BAND_W-1:0] pose_table_issue_band,
    output logic                     table_pose_full,
    output logic                     table_pose_nonempty,
    output logic        [BAND_W-1:0] table_pose_newest_band,
    output logic                     table_pose_hit_s1,
    output homography_t              table_pose_hom_s1
);

  localparam int unsigned ENTRIES = 8;
  localparam int unsigned INDEX_W = $clog2(ENTRIES);

  logic [ENTRIES-1:0]              valid_q;
  logic [ENTRIES-1:0][ BAND_W-1:0] band_q;
  logic [ENTRIES-1:0][ENTRIES-1:0] newer_q;  // newer_q[i][j]: entry i accepted after j
  logic [ BAND_W-1:0]              newest_band_q;
  logic [ENTRIES-1:0]              removed;
  logic [ENTRIES-1:0]              free;
  logic [INDEX_W-1:0]              free_index;
  logic [ENTRIES-1:0]              write_onehot;
  logic [ENTRIES-1:0]              eligible;
  logic [ENTRIES-1:0]              newest;
  logic [INDEX_W-1:0]              select_index;
  logic                            select_hit;
  logic [ENTRIES-1:0]              retired;

  assign table_pose_full        = &valid_q;
  assign table_pose_nonempty    = |valid_q;
  assign table_pose_newest_band = newest_band_q;

  // ---------------------------------------------------------------------------
  // Removal and free entry
  // ---------------------------------------------------------------------------
  // A new entry replaces every entry of the same or a later band, so the
  // newest entry always holds the highest band of the table.
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      removed[i] = pose_table_write && valid_q[i] && (band_q[i] >= pose_table_band);
      free[i]    = !valid_q[i] || removed[i] || pose_table_flush;
    end
    free_index = '0;
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (free[i]) begin
        free_index = INDEX_W'(i);
      end
    end
  end

  assign write_onehot = pose_table_write ? (ENTRIES'(1) << free_index) : '0;

  // ---------------------------------------------------------------------------
  // Selection at job issue
  // ---------------------------------------------------------------------------
  // Sequence numbers of entries only grow between flushes, so the newest
  // eligible entry by acceptance order holds the highest sequence number.
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      eligible[i] = valid_q[i] && (band_q[i] <= pose_table_issue_band);
    end
    for (int i = 0; i < ENTRIES; i++) begin
      newest[i] = eligible[i];
      for (int j = 0; j < ENTRIES; j++) begin
        if (eligible[j] && newer_q[j][i]) begin
          newest[i] = 1'b0;
        end
      end
    end
    select_index = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (newest[i]) begin
        select_index = INDEX_W'(i);
      end
    end
  end

  // A flush in the issue cycle empties the table before the selection.
  assign select_hit = pose_table_issue && !pose_table_flush && (|eligible);
  assign retired    = pose_table_issue ? eligible : '0;

  // ---------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q       <= '0;
      newer_q       <= '0;
      newest_band_q <= '0;
    end else begin
      if (pose_table_flush) begin
        valid_q <= write_onehot;
      end else begin
        valid_q <= (valid_q & ~retired & ~removed) | write_onehot;
      end
      if (pose_table_write) begin
        newest_band_q <= pose_table_band;
      end
      for (int i = 0; i < ENTRIES; i++) begin
        if (write_onehot[i]) begin
          newer_q[i] <= valid_q;
          for (int j = 0; j < ENTRIES; j++) begin
            newer_q[j][i] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < ENTRIES; i++) begin
      if (write_onehot[i]) begin
        band_q[i] <= pose_table_band;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_pose_hit_s1 <= 1'b0;
    end else begin
      table_pose_hit_s1 <= select_hit;
    end
  end

  // ---------------------------------------------------------------------------
  // Homography store
  // ---------------------------------------------------------------------------
  vgm_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(NUM_COEFFS * COEFF_W)
  ) u_hom_ram (
      .clk      (clk),
      .rst_n    (rst_n),
      .ram_we   (pose_table_write),
      .ram_waddr(free_index),
      .ram_wdata(pose_table_hom),
      .ram_re   (select_hit),
      .ram_raddr(select_index),
      .ram_rdata(table_pose_hom_s1)
  );

endmodule

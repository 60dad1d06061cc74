// =============================================================================
// vgm_pose.sv : pose intake, acceptance checks and band selection
// =============================================================================
module vgm_pose
  import vgm_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            pose_valid,
    output logic                                            pose_ready,
    input  logic                                            pose_eye,
    input  logic       [            BAND_W-1:0]             pose_band,
    input  logic       [             SEQ_W-1:0]             pose_seq,
    input  logic       [NUM_COEFFS*COEFF_W-1:0]             pose_coeff,
    input  logic       [          NUM_EYES-1:0]             timing_pose_job_valid,
    input  band_job_t  [          NUM_EYES-1:0]             timing_pose_job,
    input  logic       [          NUM_EYES-1:0][BAND_W-1:0] timing_pose_next_band,
    input  logic       [          NUM_EYES-1:0][BAND_W-1:0] timing_pose_num_bands,
    output logic       [          NUM_EYES-1:0]             pose_coord_job_valid,
    output coord_job_t [          NUM_EYES-1:0]             pose_coord_job,
    output logic       [          NUM_EYES-1:0]             pose_regs_reject
);

  localparam logic [COEFF_W-1:0] COEFF_ONE = 32'h1000_0000;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  logic        [NUM_EYES-1:0]            table_full;
  logic                                  accept;
  logic        [   SEQ_W-1:0]            seq_delta;
  logic                                  seq_newer;
  logic                                  band_stale;
  logic                                  band_late;
  logic                                  band_range;
  logic                                  reject;
  logic        [NUM_EYES-1:0]            store;
  logic        [NUM_EYES-1:0]            last_seq_valid_q;
  logic        [NUM_EYES-1:0][SEQ_W-1:0] last_seq_q;
  logic        [NUM_EYES-1:0]            reject_q;
  logic        [NUM_EYES-1:0]            hit_s1;
  homography_t [NUM_EYES-1:0]            table_hom_s1;
  logic        [NUM_EYES-1:0]            job_valid_s1_q;
  band_job_t   [NUM_EYES-1:0]            job_s1_q;
  logic        [NUM_EYES-1:0]            job_valid_s2_q;
  band_job_t   [NUM_EYES-1:0]            job_s2_q;
  homography_t [NUM_EYES-1:0]            hom_s2_q;
  homography_t                           identity;

  always_comb begin
    identity    = '0;
    identity[0] = COEFF_ONE;
    identity[4] = COEFF_ONE;
    identity[8] = COEFF_ONE;
  end

  // ---------------------------------------------------------------------------
  // Intake
  // ---------------------------------------------------------------------------
  // The synchronized reset gates ready so that it is low in reset and high in
  // the first cycle out of it.
  assign pose_ready = rst_n && !table_full[pose_eye];
  assign accept = pose_valid && pose_ready;

  // Serial-number order over 16 bits, with no last number after reset
  assign seq_delta = pose_seq - last_seq_q[pose_eye];
  assign seq_newer = !last_seq_valid_q[pose_eye] || ((seq_delta != '0) && !seq_delta[SEQ_W-1]);

  // From the rollover cycle on, the next band to issue is band 0 of the next
  // frame, so only the issuing last band is late then.
  assign band_stale = (pose_band < timing_pose_next_band[pose_eye]) &&
      !(timing_pose_job_valid[pose_eye] && timing_pose_job[pose_eye].last_band);
  assign band_late  = timing_pose_job_valid[pose_eye] &&
      (pose_band == timing_pose_job[pose_eye].band);
  assign band_range = (pose_band >= timing_pose_num_bands[pose_eye]);
  assign reject = !seq_newer || band_stale || band_late || band_range;

  always_comb begin
    store = '0;
    store[pose_eye] = accept && !reject;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_seq_valid_q <= '0;
      last_seq_q       <= '0;
      reject_q         <= '0;
    end else begin
      for (int eye = 0; eye < NUM_EYES; eye++) begin
        if (store[eye]) begin
          last_seq_valid_q[eye] <= 1'b1;
          last_seq_q[eye]       <= pose_seq;
        end
        reject_q[eye] <= accept && reject && (pose_eye == 1'(eye));
      end
    end
  end

  assign pose_regs_reject = reject_q;

  // ---------------------------------------------------------------------------
  // Per-eye tables
  // ---------------------------------------------------------------------------
  for (genvar eye = 0; eye < NUM_EYES; eye++) begin : g_table
    vgm_pose_table u_table (
        .clk                  (clk),
        .rst_n                (rst_n),
        .pose_table_write     (store[eye]),
        .pose_table_band      (pose_band),
        .pose_table_hom       (homography_t'(pose_coeff)),
        .pose_table_issue     (timing_pose_job_valid[eye]),
        .pose_table_issue_band(timing_pose_job[eye].band),
        .table_pose_full      (table_full[eye]),
        .table_pose_hit_s1    (hit_s1[eye]),
        .table_pose_hom_s1    (table_hom_s1[eye])
    );
  end

  // ---------------------------------------------------------------------------
  // Job pipeline
  // ---------------------------------------------------------------------------
  // The job leaves two cycles after its issue, once the selected entry has
  // been read. Without a selection the eye keeps its previous homography.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid_s1_q <= '0;
      job_valid_s2_q <= '0;
      hom_s2_q       <= {NUM_EYES{identity}};
    end else begin
      job_valid_s1_q <= timing_pose_job_valid;
      job_valid_s2_q <= job_valid_s1_q;
      for (int eye = 0; eye < NUM_EYES; eye++) begin
        if (hit_s1[eye]) begin
          hom_s2_q[eye] <= table_hom_s1[eye];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int eye = 0; eye < NUM_EYES; eye++) begin
      if (timing_pose_job_valid[eye]) begin
        job_s1_q[eye] <= timing_pose_job[eye];
      end
      if (job_valid_s1_q[eye]) begin
        job_s2_q[eye] <= job_s1_q[eye];
      end
    end
  end

  always_comb begin
    for (int eye = 0; eye < NUM_EYES; eye++) begin
      pose_coord_job_valid[eye] = job_valid_s2_q[eye];
      pose_coord_job[eye].job   = job_s2_q[eye];
      pose_coord_job[eye].hom   = hom_s2_q[eye];
    end
  end

endmodule

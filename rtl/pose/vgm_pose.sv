// =============================================================================
// vgm_pose.sv : pose intake, band selection and line interpolation
// =============================================================================
module vgm_pose
  import vgm_pkg::*;
(
    // The bound checker samples rst_n in disable iff, which Verilator counts as
    // a synchronous use of an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                             clk,
    input  logic                                             rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                             pose_valid,
    output logic                                             pose_ready,
    input  logic                                             pose_eye,
    input  logic        [            BAND_W-1:0]             pose_band,
    input  logic        [             SEQ_W-1:0]             pose_seq,
    input  logic        [NUM_COEFFS*COEFF_W-1:0]             pose_coeff,
    input  logic        [          NUM_EYES-1:0]             regs_pose_enable,
    input  logic        [          NUM_EYES-1:0]             timing_pose_job_valid,
    input  band_job_t   [          NUM_EYES-1:0]             timing_pose_job,
    input  logic        [          NUM_EYES-1:0][BAND_W-1:0] timing_pose_next_band,
    input  logic        [          NUM_EYES-1:0][BAND_W-1:0] timing_pose_num_bands,
    input  logic        [          NUM_EYES-1:0]             timing_flip_valid,
    input  logic        [          NUM_EYES-1:0][BAND_W-1:0] timing_flip_band,
    output logic        [          NUM_EYES-1:0]             pose_coord_line_valid,
    input  logic        [          NUM_EYES-1:0]             coord_pose_line_ready,
    output coord_line_t [          NUM_EYES-1:0]             pose_coord_line,
    output logic        [          NUM_EYES-1:0]             pose_coord_peek_valid,
    output homography_t [          NUM_EYES-1:0]             pose_coord_peek_hom,
    output logic        [          NUM_EYES-1:0]             pose_coord_flip_valid,
    output homography_t [          NUM_EYES-1:0]             pose_coord_flip_hom,
    output logic        [          NUM_EYES-1:0]             pose_coord_flip_new,
    output logic        [          NUM_EYES-1:0]             pose_regs_reject
);

  localparam logic [COEFF_W-1:0] COEFF_ONE = 32'h1000_0000;
  localparam int unsigned DELTA_W = COEFF_W + 1;
  localparam int unsigned BAND_QUEUE_DEPTH = 2;
  localparam int unsigned BAND_ENTRY_W = $bits(band_job_t) + $bits(homography_t);
  localparam int unsigned BAND_COUNT_W = $clog2(BAND_QUEUE_DEPTH + 1);

  typedef logic [NUM_COEFFS-1:0][DELTA_W-1:0] hom_delta_t;

  typedef struct packed {
    band_job_t   job;
    homography_t hom;
  } band_entry_t;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  logic        [NUM_EYES-1:0]                     table_full;
  logic        [NUM_EYES-1:0]                     table_nonempty;
  logic        [NUM_EYES-1:0][        BAND_W-1:0] table_newest_band;
  logic        [NUM_EYES-1:0]                     enable_q;
  logic        [NUM_EYES-1:0]                     enable_rise;
  logic                                           reset_done_q;
  logic                                           eye_enabled;
  logic                                           eye_fresh;
  logic                                           removes_entry;
  logic                                           accept;
  logic        [   SEQ_W-1:0]                     seq_delta;
  logic                                           seq_newer;
  logic                                           band_stale;
  logic                                           band_late;
  logic                                           band_range;
  logic                                           reject;
  logic        [NUM_EYES-1:0]                     store;
  logic        [NUM_EYES-1:0]                     last_seq_valid_q;
  logic        [NUM_EYES-1:0][         SEQ_W-1:0] last_seq_q;
  logic        [NUM_EYES-1:0]                     reject_q;
  logic        [NUM_EYES-1:0]                     hit_s1;
  homography_t [NUM_EYES-1:0]                     table_hom_s1;
  logic        [NUM_EYES-1:0]                     job_valid_s1_q;
  band_job_t   [NUM_EYES-1:0]                     job_s1_q;
  homography_t [NUM_EYES-1:0]                     select_hom_s1;
  homography_t [NUM_EYES-1:0]                     current_q;
  homography_t                                    pose_hom;
  homography_t                                    identity;

  // Band queue, setup and line stages per eye
  logic        [NUM_EYES-1:0]                     band_push_ready;
  logic        [NUM_EYES-1:0]                     band_pop_valid;
  logic        [NUM_EYES-1:0]                     band_pop_ready;
  band_entry_t [NUM_EYES-1:0]                     band_head;
  logic        [NUM_EYES-1:0]                     setup_valid_q;
  band_job_t   [NUM_EYES-1:0]                     setup_job_q;
  homography_t [NUM_EYES-1:0]                     setup_base_q;
  hom_delta_t  [NUM_EYES-1:0]                     setup_delta_q;
  homography_t [NUM_EYES-1:0]                     prev_q;
  logic        [NUM_EYES-1:0]                     setup_take;
  logic        [NUM_EYES-1:0]                     line_valid_q;
  band_job_t   [NUM_EYES-1:0]                     line_job_q;
  logic        [NUM_EYES-1:0][LINE_IN_BAND_W-1:0] line_index_q;
  line_hom_t   [NUM_EYES-1:0]                     line_hom_q;
  hom_delta_t  [NUM_EYES-1:0]                     line_delta_q;
  logic        [NUM_EYES-1:0]                     line_fire;
  logic        [NUM_EYES-1:0]                     line_last;

  // Prefetch support
  logic                                           peek_valid_q;
  logic        [NUM_EYES-1:0]                     peek_current_q;
  homography_t [NUM_EYES-1:0]                     peek_hom_q;
  logic        [NUM_EYES-1:0]                     flip_qualify;
  logic        [NUM_EYES-1:0]                     flip_valid_q;
  logic        [NUM_EYES-1:0][        BAND_W-1:0] flip_band_q;
  homography_t [NUM_EYES-1:0]                     flip_hom_q;
  logic        [NUM_EYES-1:0]                     flip_new_q;

  always_comb begin
    identity    = '0;
    identity[0] = COEFF_ONE;
    identity[4] = COEFF_ONE;
    identity[8] = COEFF_ONE;
  end

  assign pose_hom = homography_t'(pose_coeff);

  // ---------------------------------------------------------------------------
  // Enable
  // ---------------------------------------------------------------------------
  // The first cycle an eye is seen enabled empties its table and forgets its
  // last sequence number, because the source may restart anywhere.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q     <= '0;
      reset_done_q <= 1'b0;
    end else begin
      enable_q     <= regs_pose_enable;
      reset_done_q <= 1'b1;
    end
  end

  assign enable_rise = regs_pose_enable & ~enable_q;

  // ---------------------------------------------------------------------------
  // Intake
  // ---------------------------------------------------------------------------
  // The newest entry holds the table's highest band, so one compare tells
  // whether the transfer would remove an entry. Ready rises one cycle after the
  // reset release, so a release that reaches some flops a cycle late cannot
  // split a first-cycle transfer.
  assign eye_enabled = regs_pose_enable[pose_eye];
  assign eye_fresh = !last_seq_valid_q[pose_eye] || enable_rise[pose_eye];
  assign removes_entry = table_nonempty[pose_eye] && (pose_band <= table_newest_band[pose_eye]);
  assign pose_ready    = reset_done_q && (!eye_enabled || enable_rise[pose_eye] ||
                                          !table_full[pose_eye] || removes_entry);
  assign accept = pose_valid && pose_ready;

  // Serial-number order over 16 bits
  assign seq_delta = pose_seq - last_seq_q[pose_eye];
  assign seq_newer = eye_fresh || ((seq_delta != '0) && !seq_delta[SEQ_W-1]);

  // From the rollover cycle on, the next band to issue is band 0 of the next
  // frame, so only the issuing last band is late then.
  assign band_stale = (pose_band < timing_pose_next_band[pose_eye]) &&
      !(timing_pose_job_valid[pose_eye] && timing_pose_job[pose_eye].last_band);
  assign band_late = timing_pose_job_valid[pose_eye] &&
      (pose_band == timing_pose_job[pose_eye].band);
  assign band_range = (pose_band >= timing_pose_num_bands[pose_eye]);
  assign reject = !seq_newer || band_stale || band_late || band_range;

  always_comb begin
    store = '0;
    store[pose_eye] = accept && eye_enabled && !reject;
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
        end else if (enable_rise[eye]) begin
          last_seq_valid_q[eye] <= 1'b0;
        end
        reject_q[eye] <= accept && eye_enabled && reject && (pose_eye == 1'(eye));
      end
    end
  end

  assign pose_regs_reject = reject_q;

  // ---------------------------------------------------------------------------
  // Per-eye tables
  // ---------------------------------------------------------------------------
  for (genvar eye = 0; eye < NUM_EYES; eye++) begin : g_table
    vgm_pose_table u_table (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .pose_table_write      (store[eye]),
        .pose_table_band       (pose_band),
        .pose_table_hom        (pose_hom),
        .pose_table_flush      (enable_rise[eye]),
        .pose_table_issue      (timing_pose_job_valid[eye]),
        .pose_table_issue_band (timing_pose_job[eye].band),
        .table_pose_full       (table_full[eye]),
        .table_pose_nonempty   (table_nonempty[eye]),
        .table_pose_newest_band(table_newest_band[eye]),
        .table_pose_hit_s1     (hit_s1[eye]),
        .table_pose_hom_s1     (table_hom_s1[eye])
    );
  end

  // ---------------------------------------------------------------------------
  // Band selection
  // ---------------------------------------------------------------------------
  // The selected entry is read one cycle after the issue. Without a selection
  // the eye keeps its previous homography.
  always_comb begin
    for (int eye = 0; eye < NUM_EYES; eye++) begin
      select_hom_s1[eye] = hit_s1[eye] ? table_hom_s1[eye] : current_q[eye];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid_s1_q <= '0;
      current_q      <= {NUM_EYES{identity}};
    end else begin
      job_valid_s1_q <= timing_pose_job_valid;
      for (int eye = 0; eye < NUM_EYES; eye++) begin
        if (job_valid_s1_q[eye]) begin
          current_q[eye] <= select_hom_s1[eye];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int eye = 0; eye < NUM_EYES; eye++) begin
      if (timing_pose_job_valid[eye]) begin
        job_s1_q[eye] <= timing_pose_job[eye];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Line interpolation per eye
  // ---------------------------------------------------------------------------
  // H_line x 16 = 16 H_prev + (l + 1) (H_b - H_prev) is built by adding the
  // difference once per line, which is exact in 36 bits because every line
  // lies between 16 H_prev and 16 H_b.
  for (genvar eye = 0; eye < NUM_EYES; eye++) begin : g_interp
    band_entry_t                    band_push;
    // The queue's room is checked through its ready by the bound checker.
    /* verilator lint_off UNUSEDSIGNAL */
    logic        [BAND_COUNT_W-1:0] band_count;
    /* verilator lint_on UNUSEDSIGNAL */
    logic                           band_restart;
    homography_t                    band_base;
    hom_delta_t                     band_delta;
    line_hom_t                      line_first;
    line_hom_t                      line_next;

    assign band_push.job = job_s1_q[eye];
    assign band_push.hom = select_hom_s1[eye];

    vgm_fifo #(
        .WIDTH(BAND_ENTRY_W),
        .DEPTH(BAND_QUEUE_DEPTH)
    ) u_band_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(job_valid_s1_q[eye]),
        .push_ready(band_push_ready[eye]),
        .push_data (band_push),
        .pop_valid (band_pop_valid[eye]),
        .pop_ready (band_pop_ready[eye]),
        .pop_data  (band_head[eye]),
        .fifo_count(band_count)
    );

    // Band 0 and the flip band start from their own homography.
    assign band_restart = (band_head[eye].job.band == '0) || band_head[eye].job.flip;
    assign band_base    = band_restart ? band_head[eye].hom : prev_q[eye];

    always_comb begin
      for (int i = 0; i < NUM_COEFFS; i++) begin
        band_delta[i] = DELTA_W'($signed(band_head[eye].hom[i])) - DELTA_W'($signed(band_base[i]));
        line_first[i] = {setup_base_q[eye][i], HOM_EXTRA_W'(0)} +
            LCOEFF_W'($signed(setup_delta_q[eye][i]));
        line_next[i] = line_hom_q[eye][i] + LCOEFF_W'($signed(line_delta_q[eye][i]));
      end
    end

    assign band_pop_ready[eye] = !setup_valid_q[eye] || setup_take[eye];
    assign line_fire[eye] = line_valid_q[eye] && coord_pose_line_ready[eye];
    assign line_last[eye] = (line_index_q[eye] == LINE_IN_BAND_W'(BAND_LINES - 1));
    assign setup_take[eye] = setup_valid_q[eye] &&
        (!line_valid_q[eye] || (line_fire[eye] && line_last[eye]));

    // Setup stage
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        setup_valid_q[eye] <= 1'b0;
        prev_q[eye]        <= identity;
      end else begin
        if (band_pop_valid[eye] && band_pop_ready[eye]) begin
          setup_valid_q[eye] <= 1'b1;
          prev_q[eye]        <= band_head[eye].hom;
        end else if (setup_take[eye]) begin
          setup_valid_q[eye] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (band_pop_valid[eye] && band_pop_ready[eye]) begin
        setup_job_q[eye]   <= band_head[eye].job;
        setup_base_q[eye]  <= band_base;
        setup_delta_q[eye] <= band_delta;
      end
    end

    // Line stage
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        line_valid_q[eye] <= 1'b0;
        line_index_q[eye] <= '0;
      end else begin
        if (setup_take[eye]) begin
          line_valid_q[eye] <= 1'b1;
          line_index_q[eye] <= '0;
        end else if (line_fire[eye]) begin
          line_index_q[eye] <= line_index_q[eye] + 1'b1;
          if (line_last[eye]) begin
            line_valid_q[eye] <= 1'b0;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (setup_take[eye]) begin
        line_job_q[eye]   <= setup_job_q[eye];
        line_hom_q[eye]   <= line_first;
        line_delta_q[eye] <= setup_delta_q[eye];
      end else if (line_fire[eye]) begin
        line_hom_q[eye] <= line_next;
      end
    end

    assign pose_coord_line_valid[eye]        = line_valid_q[eye];
    assign pose_coord_line[eye].job          = line_job_q[eye];
    assign pose_coord_line[eye].line_in_band = line_index_q[eye];
    assign pose_coord_line[eye].hom          = line_hom_q[eye];
  end

  // ---------------------------------------------------------------------------
  // Newest homography for the lookahead trace
  // ---------------------------------------------------------------------------
  // After a flush the table is empty, and the last selected homography, which
  // no later issue can change until a pose is stored, stands in for it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peek_valid_q   <= 1'b0;
      peek_current_q <= '1;
      peek_hom_q     <= {NUM_EYES{identity}};
    end else begin
      peek_valid_q <= 1'b1;
      for (int eye = 0; eye < NUM_EYES; eye++) begin
        if (store[eye]) begin
          peek_current_q[eye] <= 1'b0;
          peek_hom_q[eye]     <= pose_hom;
        end else if (enable_rise[eye]) begin
          peek_current_q[eye] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int eye = 0; eye < NUM_EYES; eye++) begin
      pose_coord_peek_valid[eye] = peek_valid_q;
      pose_coord_peek_hom[eye]   = peek_current_q[eye] ? current_q[eye] : peek_hom_q[eye];
    end
  end

  // ---------------------------------------------------------------------------
  // Homography for the flip prefetch
  // ---------------------------------------------------------------------------
  // A stored pose qualifies when it targets the flip band or a later band of
  // the frame that holds the flip band. A flip band below the next band to
  // issue lies in the next frame.
  always_comb begin
    for (int eye = 0; eye < NUM_EYES; eye++) begin
      logic [BAND_W-1:0] next_band;
      logic              flip_issuing;
      next_band = (timing_pose_job_valid[eye] && timing_pose_job[eye].last_band) ?
          '0 : timing_pose_next_band[eye];
      flip_issuing = timing_pose_job_valid[eye] &&
          (timing_pose_job[eye].band == timing_flip_band[eye]);
      flip_qualify[eye] = store[eye] && timing_flip_valid[eye] && !flip_issuing &&
          (timing_flip_band[eye] >= next_band) && (pose_band >= timing_flip_band[eye]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flip_valid_q <= '0;
      flip_band_q  <= '0;
      flip_new_q   <= '0;
    end else begin
      flip_band_q <= timing_flip_band;
      flip_new_q  <= flip_qualify;
      for (int eye = 0; eye < NUM_EYES; eye++) begin
        if (flip_qualify[eye]) begin
          flip_valid_q[eye] <= 1'b1;
        end else if (!timing_flip_valid[eye] || (timing_flip_band[eye] != flip_band_q[eye])) begin
          flip_valid_q[eye] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int eye = 0; eye < NUM_EYES; eye++) begin
      if (flip_qualify[eye]) begin
        flip_hom_q[eye] <= pose_hom;
      end
    end
  end

  assign pose_coord_flip_valid = flip_valid_q;
  assign pose_coord_flip_hom   = flip_hom_q;
  assign pose_coord_flip_new   = flip_new_q;

endmodule

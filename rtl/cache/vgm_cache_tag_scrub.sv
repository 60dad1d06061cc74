// =============================================================================
// vgm_cache_tag_scrub.sv : tag row clear after reset and number recycling
// =============================================================================
module vgm_cache_tag_scrub
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    // buffer numbers
    input  logic                                        window_tag_num_claim,
    input  logic     [  BUFNUM_W-1:0]                   window_tag_claim_num,
    input  logic     [BUFNUM_NUM-1:0]                   tag_scrub_alloc_num,
    output logic                                        scrub_tag_init,
    output logic     [BUFNUM_NUM-1:0]                   scrub_tag_wait,
    output logic                                        scrub_tag_hungry,
    // read copies left free by the ports, and allocation writes
    input  logic     [  BANK_NUM-1:0][TAG_COPY_NUM-1:0] tag_scrub_copy_busy,
    input  logic     [  BANK_NUM-1:0]                   tag_scrub_bank_write,
    input  tag_row_t [  BANK_NUM-1:0][TAG_COPY_NUM-1:0] tag_scrub_rdata,
    // scrub reads and writes
    output logic     [  BANK_NUM-1:0][TAG_COPY_NUM-1:0] scrub_tag_read,
    output logic     [  BANK_NUM-1:0][       SET_W-1:0] scrub_tag_read_set,
    output logic     [  BANK_NUM-1:0]                   scrub_tag_write,
    output logic     [  BANK_NUM-1:0][       SET_W-1:0] scrub_tag_write_set,
    output tag_row_t [  BANK_NUM-1:0]                   scrub_tag_write_row
);

  // ---------------------------------------------------------------------------
  // Reset pass
  // ---------------------------------------------------------------------------
  // Every row of every bank is written empty, without a read, because RAM
  // contents are never relied on. Lookups wait until the pass is done.
  logic             init_q;
  logic [SET_W-1:0] init_set_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_q     <= 1'b1;
      init_set_q <= '0;
    end else if (init_q) begin
      init_set_q <= init_set_q + 1'b1;
      if (init_set_q == SET_W'(SET_NUM - 1)) begin
        init_q <= 1'b0;
      end
    end
  end

  assign scrub_tag_init = init_q;

  // ---------------------------------------------------------------------------
  // Numbers to clear
  // ---------------------------------------------------------------------------
  // A number is dirty once a line was allocated under it. Claiming a dirty
  // number starts a pass over every set of every bank, restarting any pass
  // already under way so that the new number sees every set.
  logic [BUFNUM_NUM-1:0] dirty_q;
  logic [BUFNUM_NUM-1:0] mask_q;
  logic [  BANK_NUM-1:0] pending_q;
  logic                  restart;
  logic                  pass_done;

  assign restart   = window_tag_num_claim && dirty_q[window_tag_claim_num];
  assign pass_done = (mask_q != '0) && (pending_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty_q <= '0;
      mask_q  <= '0;
    end else begin
      for (int n = 0; n < BUFNUM_NUM; n++) begin
        if (tag_scrub_alloc_num[n]) begin
          dirty_q[n] <= 1'b1;
        end else if (pass_done && mask_q[n]) begin
          dirty_q[n] <= 1'b0;
        end
        if (restart && (window_tag_claim_num == BUFNUM_W'(n))) begin
          mask_q[n] <= 1'b1;
        end else if (pass_done) begin
          mask_q[n] <= 1'b0;
        end
      end
    end
  end

  assign scrub_tag_wait = mask_q;

  // ---------------------------------------------------------------------------
  // Set walk per bank
  // ---------------------------------------------------------------------------
  // A set is read through any of the four copies that the ports leave free
  // and written in the next cycle unless an allocation writes the bank. A
  // blocked write reads the set again.
  localparam int unsigned COPY_W = $clog2(TAG_COPY_NUM);

  logic     [BANK_NUM-1:0][ SET_W-1:0] set_q;
  logic     [BANK_NUM-1:0]             read_q;
  logic     [BANK_NUM-1:0][COPY_W-1:0] copy_q;
  logic     [BANK_NUM-1:0]             write_now;
  logic     [BANK_NUM-1:0]             read_now;
  logic     [BANK_NUM-1:0][COPY_W-1:0] copy_now;
  tag_row_t [BANK_NUM-1:0]             row_now;

  always_comb begin
    for (int b = 0; b < BANK_NUM; b++) begin
      row_now[b]   = tag_scrub_rdata[b][copy_q[b]];

      write_now[b] = read_q[b] && !tag_scrub_bank_write[b] && !restart && !init_q;

      copy_now[b]  = '0;
      for (int c = TAG_COPY_NUM - 1; c >= 0; c--) begin
        if (!tag_scrub_copy_busy[b][c]) begin
          copy_now[b] = COPY_W'(c);
        end
      end
      read_now[b] = pending_q[b] && !restart && !init_q &&
                    (tag_scrub_copy_busy[b] != '1) &&
                    !(write_now[b] && (set_q[b] == SET_W'(SET_NUM - 1)));

      scrub_tag_read_set[b] = write_now[b] ? set_q[b] + 1'b1 : set_q[b];
      scrub_tag_read[b] = '0;
      if (read_now[b]) begin
        scrub_tag_read[b][copy_now[b]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_q     <= '0;
      read_q    <= '0;
      copy_q    <= '0;
      pending_q <= '0;
    end else begin
      for (int b = 0; b < BANK_NUM; b++) begin
        read_q[b] <= read_now[b];
        if (read_now[b]) begin
          copy_q[b] <= copy_now[b];
        end
        if (restart) begin
          set_q[b]     <= '0;
          pending_q[b] <= 1'b1;
        end else if (write_now[b]) begin
          set_q[b] <= set_q[b] + 1'b1;
          if (set_q[b] == SET_W'(SET_NUM - 1)) begin
            pending_q[b] <= 1'b0;
          end
        end
      end
    end
  end

  // A bank whose read copies stay busy for STARVE_MAX cycles holds off new
  // lookups for a cycle, so a dense stream of requests cannot stall a pass.
  localparam int unsigned STARVE_W = 4;
  localparam int unsigned STARVE_MAX = (1 << STARVE_W) - 1;

  logic [BANK_NUM-1:0][STARVE_W-1:0] starve_q;
  logic [BANK_NUM-1:0]               starved;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starve_q <= '0;
    end else begin
      for (int b = 0; b < BANK_NUM; b++) begin
        if (!pending_q[b] || write_now[b] || restart) begin
          starve_q[b] <= '0;
        end else if (!starved[b]) begin
          starve_q[b] <= starve_q[b] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < BANK_NUM; b++) begin
      starved[b] = starve_q[b] == STARVE_W'(STARVE_MAX);
    end
  end

  assign scrub_tag_hungry = starved != '0;

  // ---------------------------------------------------------------------------
  // Writes
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int b = 0; b < BANK_NUM; b++) begin
      scrub_tag_write[b]     = init_q || write_now[b];
      scrub_tag_write_set[b] = init_q ? init_set_q : set_q[b];
      scrub_tag_write_row[b] = '0;
      if (!init_q) begin
        scrub_tag_write_row[b] = row_now[b];
        for (int w = 0; w < WAY_NUM; w++) begin
          if (mask_q[row_now[b].way[w].num]) begin
            scrub_tag_write_row[b].way[w].valid = 1'b0;
          end
        end
      end
    end
  end

endmodule

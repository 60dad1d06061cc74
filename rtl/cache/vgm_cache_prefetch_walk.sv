// =============================================================================
// vgm_cache_prefetch_walk.sv : walk of one segment's added tiles in 2x2 windows
// =============================================================================
module vgm_cache_prefetch_walk
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
  import vgm_cache_prefetch_pkg::*;
#(
    parameter bit NEIGHBOR = 1'b1  // apply the neighbour rule
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // segment from stage 2
    input  logic                           walk_load,
    input  logic        [ FRAME_TAG_W-1:0] load_frame,
    input  store_word_t                    load_new,
    input  store_word_t                    load_old,
    input  rect_t       [    RECT_NUM-1:0] load_rect,
    input  logic        [    RECT_NUM-1:0] load_mask,
    input  logic                           load_neighbor,
    input  store_word_t                    load_neighbor_new,
    input  store_word_t                    load_neighbor_old,
    // windows
    input  logic                           walk_step,
    input  logic                           walk_cancel,
    output logic                           walk_active,
    output logic                           walk_free,
    output logic                           walk_tiles,
    output chan_tiles_t                    walk_window,
    output logic        [ FRAME_TAG_W-1:0] walk_frame,
    // cursors for the bound checker
    output logic        [NUM_CHANNELS-1:0] walk_chan_active,
    output tile_t       [NUM_CHANNELS-1:0] walk_cursor,
    output tile_range_t [NUM_CHANNELS-1:0] walk_box
);

  logic        [ FRAME_TAG_W-1:0]                    frame_q;
  store_word_t                                       new_q;
  store_word_t                                       old_q;
  logic                                              neighbor_q;
  store_word_t                                       neighbor_new_q;
  store_word_t                                       neighbor_old_q;
  rect_t       [    RECT_NUM-1:0]                    rect_q;
  logic        [NUM_CHANNELS-1:0]                    active_q;
  logic        [NUM_CHANNELS-1:0][      RECT_IW-1:0] index_q;
  logic        [NUM_CHANNELS-1:0][RECT_PER_CHAN-1:0] pending_q;
  logic        [NUM_CHANNELS-1:0][      BLOCK_W-1:0] x_q;
  logic        [NUM_CHANNELS-1:0][      BLOCK_W-1:0] y_q;
  tile_range_t [NUM_CHANNELS-1:0]                    box;
  logic        [NUM_CHANNELS-1:0]                    row_end;
  logic        [NUM_CHANNELS-1:0]                    rect_end;
  logic        [NUM_CHANNELS-1:0]                    chan_last;
  logic        [NUM_CHANNELS-1:0][      RECT_IW-1:0] next_index;
  logic        [NUM_CHANNELS-1:0][      RECT_IW-1:0] load_index;
  logic        [NUM_CHANNELS-1:0][RECT_PER_CHAN-1:0] load_pending;
  chan_tiles_t [NUM_CHANNELS-1:0]                    tiles;
  logic        [NUM_CHANNELS-1:0]                    sent_q;
  logic        [NUM_CHANNELS-1:0]                    waiting;
  logic        [NUM_CHANNELS-1:0]                    pick;
  logic                                              pick_last;
  logic                                              advance;
  logic                                              done;

  // Current block of each channel and the end of its row and rectangle
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      box[c] = rect_q[RECT_PER_CHAN*c+int'(index_q[c])].box;
      row_end[c] = x_q[c] == box[c].hi.tx[TILE_W-1:1];
      rect_end[c] = row_end[c] && (y_q[c] == box[c].hi.ty[TILE_W-1:1]);
      next_index[c] = first_rect(pending_q[c]);
      chan_last[c] = !active_q[c] || (rect_end[c] && (pending_q[c] == '0));
      load_index[c] = first_rect(load_mask[RECT_PER_CHAN*c+:RECT_PER_CHAN]);
      load_pending[c] = load_mask[RECT_PER_CHAN*c+:RECT_PER_CHAN] &
                        ~(RECT_PER_CHAN'(1) << load_index[c]);
    end
  end

  // Tiles of each channel's block, less those another rule skips. Every
  // range test splits into two column and two row tests of the block.
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      logic [1:0]      box_x;
      logic [1:0]      box_y;
      logic [1:0]      test_x;
      logic [1:0]      test_y;
      logic [1:0][1:0] skipped;
      logic [1:0][1:0] in_neighbor_new;
      logic [1:0][1:0] in_neighbor_old;

      box_x           = span_in(x_q[c], box[c].lo.tx, box[c].hi.tx);
      box_y           = span_in(y_q[c], box[c].lo.ty, box[c].hi.ty);
      skipped         = '0;
      in_neighbor_new = '0;
      in_neighbor_old = '0;
      for (int e = 0; e < NUM_CHANNELS; e++) begin
        // earlier channels' new ranges
        if (e < c) begin
          test_x = span_in(x_q[c], new_q[e].range.lo.tx, new_q[e].range.hi.tx);
          test_y = span_in(y_q[c], new_q[e].range.lo.ty, new_q[e].range.hi.ty);
          for (int j = 0; j < 2; j++) begin
            for (int i = 0; i < 2; i++) begin
              skipped[j][i] = skipped[j][i] || (new_q[e].valid && test_x[i] && test_y[j]);
            end
          end
        end

        // other channels' previous ranges
        if (e != c) begin
          test_x = span_in(x_q[c], old_q[e].range.lo.tx, old_q[e].range.hi.tx);
          test_y = span_in(y_q[c], old_q[e].range.lo.ty, old_q[e].range.hi.ty);
          for (int j = 0; j < 2; j++) begin
            for (int i = 0; i < 2; i++) begin
              skipped[j][i] = skipped[j][i] || (old_q[e].valid && test_x[i] && test_y[j]);
            end
          end
        end

        // tiles the neighbour chose
        test_x = span_in(x_q[c], neighbor_new_q[e].range.lo.tx, neighbor_new_q[e].range.hi.tx);
        test_y = span_in(y_q[c], neighbor_new_q[e].range.lo.ty, neighbor_new_q[e].range.hi.ty);
        for (int j = 0; j < 2; j++) begin
          for (int i = 0; i < 2; i++) begin
            in_neighbor_new[j][i] = in_neighbor_new[j][i] ||
                                    (neighbor_new_q[e].valid && test_x[i] && test_y[j]);
          end
        end
        test_x = span_in(x_q[c], neighbor_old_q[e].range.lo.tx, neighbor_old_q[e].range.hi.tx);
        test_y = span_in(y_q[c], neighbor_old_q[e].range.lo.ty, neighbor_old_q[e].range.hi.ty);
        for (int j = 0; j < 2; j++) begin
          for (int i = 0; i < 2; i++) begin
            in_neighbor_old[j][i] = in_neighbor_old[j][i] ||
                                    (neighbor_old_q[e].valid && test_x[i] && test_y[j]);
          end
        end
      end

      for (int j = 0; j < 2; j++) begin
        for (int i = 0; i < 2; i++) begin
          logic skip;
          skip = skipped[j][i] || (neighbor_q && in_neighbor_new[j][i] && !in_neighbor_old[j][i]);
          tiles[c].need[2*j+i] = active_q[c] && box_x[i] && box_y[j] && !skip;
          tiles[c].tile[2*j+i].tx = {x_q[c], 1'(i)};
          tiles[c].tile[2*j+i].ty = {y_q[c], 1'(j)};
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Windows of one step, one per cycle
  // ---------------------------------------------------------------------------
  // The blocks of one step hold disjoint tiles, because each channel skips
  // the new ranges of the channels before it, so only empty windows are left
  // out. The cursors move with the last window of the step.
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      waiting[c] = (tiles[c].need != '0) && !sent_q[c];
    end
    pick = waiting & ~(waiting - 1'b1);
  end

  assign pick_last = (waiting & ~pick) == '0;
  assign advance   = walk_step && pick_last;

  always_comb begin
    walk_window = tiles[0];
    for (int c = NUM_CHANNELS - 1; c >= 0; c--) begin
      if (pick[c]) begin
        walk_window = tiles[c];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= '0;
    end else if (walk_load || walk_cancel || advance) begin
      sent_q <= '0;
    end else if (walk_step) begin
      sent_q <= sent_q | pick;
    end
  end

  assign done             = advance && (&chan_last);
  assign walk_active      = active_q != '0;
  assign walk_free        = (active_q == '0) || done;
  assign walk_tiles       = waiting != '0;
  assign walk_frame       = frame_q;
  assign walk_chan_active = active_q;
  assign walk_box         = box;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_cursor
    assign walk_cursor[c] = '{tx: {x_q[c], 1'b0}, ty: {y_q[c], 1'b0}};
  end

  // Segment fields
  always_ff @(posedge clk) begin
    if (walk_load) begin
      frame_q <= load_frame;
      new_q   <= load_new;
      old_q   <= load_old;
      rect_q  <= load_rect;
    end
  end

  // Flip segments never use the neighbour rule
  if (NEIGHBOR) begin : g_neighbor
    always_ff @(posedge clk) begin
      if (walk_load) begin
        neighbor_q     <= load_neighbor;
        neighbor_new_q <= load_neighbor_new;
        neighbor_old_q <= load_neighbor_old;
      end
    end
  end else begin : g_no_neighbor
    assign neighbor_q     = 1'b0;
    assign neighbor_new_q = '0;
    assign neighbor_old_q = '0;

    // The flip walker's neighbour inputs are tied off by its parameter
    logic unused_neighbor;
    assign unused_neighbor = ^{load_neighbor, load_neighbor_new, load_neighbor_old};
  end

  // Channel cursors
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q  <= '0;
      index_q   <= '0;
      pending_q <= '0;
      x_q       <= '0;
      y_q       <= '0;
    end else if (walk_load) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        active_q[c]  <= load_mask[RECT_PER_CHAN*c+:RECT_PER_CHAN] != '0;
        index_q[c]   <= load_index[c];
        pending_q[c] <= load_pending[c];
        x_q[c]       <= load_rect[RECT_PER_CHAN*c+int'(load_index[c])].box.lo.tx[TILE_W-1:1];
        y_q[c]       <= load_rect[RECT_PER_CHAN*c+int'(load_index[c])].box.lo.ty[TILE_W-1:1];
      end
    end else if (walk_cancel) begin
      active_q <= '0;
    end else if (advance) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (active_q[c]) begin
          if (!row_end[c]) begin
            x_q[c] <= x_q[c] + 1'b1;
          end else if (!rect_end[c]) begin
            x_q[c] <= box[c].lo.tx[TILE_W-1:1];
            y_q[c] <= y_q[c] + 1'b1;
          end else if (pending_q[c] != '0) begin
            index_q[c]   <= next_index[c];
            pending_q[c] <= pending_q[c] & ~(RECT_PER_CHAN'(1) << next_index[c]);
            x_q[c]       <= rect_q[RECT_PER_CHAN*c+int'(next_index[c])].box.lo.tx[TILE_W-1:1];
            y_q[c]       <= rect_q[RECT_PER_CHAN*c+int'(next_index[c])].box.lo.ty[TILE_W-1:1];
          end else begin
            active_q[c] <= 1'b0;
          end
        end
      end
    end
  end

endmodule

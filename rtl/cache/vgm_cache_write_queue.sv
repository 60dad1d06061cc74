// =============================================================================
// vgm_cache_write_queue.sv : fill lines waiting for one bank's arrays
// =============================================================================
module vgm_cache_write_queue
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
#(
    parameter  int unsigned DEPTH   = 2,
    localparam int unsigned INDEX_W = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    // fill line from the fill buffer
    input  logic                                       data_wq_push,
    input  logic       [     DATA_AW-1:0]              data_wq_push_addr,
    input  logic       [      SLOT_W-1:0]              data_wq_push_slot,
    input  chan_line_t [NUM_CHANNELS-1:0]              data_wq_push_line,
    output logic       [     COUNT_W-1:0]              wq_data_count,
    // array reads of this cycle, and forwarding to them
    input  logic       [NUM_CHANNELS-1:0]              data_wq_read,
    input  logic       [NUM_CHANNELS-1:0][DATA_AW-1:0] data_wq_read_addr,
    output logic       [NUM_CHANNELS-1:0]              wq_data_hit,
    output logic       [NUM_CHANNELS-1:0][INDEX_W-1:0] wq_data_hit_index,
    // forwarded lines, one cycle after the hit
    input  logic       [NUM_CHANNELS-1:0][INDEX_W-1:0] data_wq_forward_index,
    output chan_line_t [NUM_CHANNELS-1:0]              wq_data_forward_line,
    // array writes
    output logic       [NUM_CHANNELS-1:0]              wq_array_we,
    output logic       [NUM_CHANNELS-1:0][DATA_AW-1:0] wq_array_addr,
    output chan_line_t [NUM_CHANNELS-1:0]              wq_array_line,
    output logic       [NUM_CHANNELS-1:0][ SLOT_W-1:0] wq_array_slot,
    // slot of the oldest line once all three channels hold it
    output logic                                       wq_data_free_valid,
    output logic       [      SLOT_W-1:0]              wq_data_free_slot,
    input  logic                                       data_wq_free
);

  // ---------------------------------------------------------------------------
  // Storage and pointers
  // ---------------------------------------------------------------------------
  // Lines enter all three channels together, and each channel writes them in
  // order, so channel c has written the written_q[c] oldest lines. A line
  // leaves once every channel has written it.
  logic       [     DATA_AW-1:0]              addr_q      [DEPTH];
  logic       [      SLOT_W-1:0]              slot_q      [DEPTH];
  chan_line_t [NUM_CHANNELS-1:0]              line_q      [DEPTH];
  logic       [     INDEX_W-1:0]              head_q;
  logic       [     COUNT_W-1:0]              count_q;
  logic       [NUM_CHANNELS-1:0][COUNT_W-1:0] written_q;
  logic       [     INDEX_W-1:0]              tail;
  logic       [NUM_CHANNELS-1:0][INDEX_W-1:0] write_index;

  function automatic logic [INDEX_W-1:0] ring(input logic [INDEX_W-1:0] base,
                                              input logic [COUNT_W-1:0] offset);
    return INDEX_W'(ring_add(int'(base), int'(offset), DEPTH));
  endfunction

  assign tail          = ring(head_q, count_q);
  assign wq_data_count = count_q;

  // ---------------------------------------------------------------------------
  // Array writes
  // ---------------------------------------------------------------------------
  // A channel writes its next line in every cycle in which the data stage
  // leaves its array alone.
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      write_index[c]   = ring(head_q, written_q[c]);
      wq_array_we[c]   = (written_q[c] != count_q) && !data_wq_read[c];
      wq_array_addr[c] = addr_q[write_index[c]];
      wq_array_line[c] = line_q[write_index[c]][c];
      wq_array_slot[c] = slot_q[write_index[c]];
    end
  end

  assign wq_data_free_valid = (count_q != '0) && (written_q[0] != '0) && (written_q[1] != '0) &&
                              (written_q[2] != '0);
  assign wq_data_free_slot = slot_q[head_q];

  // ---------------------------------------------------------------------------
  // Forwarding
  // ---------------------------------------------------------------------------
  // The youngest queued line at the read address wins, and a line arriving in
  // this cycle is younger than every queued one. Lines already written into
  // the array still forward, since they match what the array holds. The hit
  // names a queue index, and the line is taken from it in the next cycle: a
  // line present now is still in place then, because a push only fills the
  // tail.
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      wq_data_hit[c]       = 1'b0;
      wq_data_hit_index[c] = tail;
      for (int k = 0; k < DEPTH; k++) begin
        logic [INDEX_W-1:0] index;
        index = ring(head_q, COUNT_W'(k));
        if ((COUNT_W'(k) < count_q) && (addr_q[index] == data_wq_read_addr[c])) begin
          wq_data_hit[c]       = 1'b1;
          wq_data_hit_index[c] = index;
        end
      end
      if (data_wq_push && (data_wq_push_addr == data_wq_read_addr[c])) begin
        wq_data_hit[c]       = 1'b1;
        wq_data_hit_index[c] = tail;
      end
      wq_data_forward_line[c] = line_q[data_wq_forward_index[c]][c];
    end
  end

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q    <= '0;
      count_q   <= '0;
      written_q <= '0;
    end else begin
      if (data_wq_free) begin
        head_q <= ring(head_q, COUNT_W'(1));
      end
      count_q <= count_q + COUNT_W'(data_wq_push) - COUNT_W'(data_wq_free);
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        written_q[c] <= written_q[c] + COUNT_W'(wq_array_we[c]) - COUNT_W'(data_wq_free);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (data_wq_push) begin
      addr_q[tail] <= data_wq_push_addr;
      slot_q[tail] <= data_wq_push_slot;
      line_q[tail] <= data_wq_push_line;
    end
  end

endmodule

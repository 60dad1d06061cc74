// =============================================================================
// vgm_cache_fill_buffer.sv : 192 fill slots of one line each
// =============================================================================
module vgm_cache_fill_buffer
  import vgm_pkg::*;
  import vgm_cache_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    // beat write
    input  logic                 rid_fill_we,
    input  logic                 rid_fill_half,
    input  logic [   SLOT_W-1:0] rid_fill_slot,
    input  logic [BEAT_BITS-1:0] rid_fill_wdata,
    // line read
    input  logic                 data_fill_re,
    input  logic [   SLOT_W-1:0] data_fill_slot,
    output logic [LINE_BITS-1:0] fill_data_rdata
);

  localparam int unsigned GROUP_NUM = 3;
  localparam int unsigned GROUP_SLOTS = SLOT_NUM / GROUP_NUM;  // 64
  localparam int unsigned INDEX_W = $clog2(GROUP_SLOTS);
  localparam int unsigned ROW_W = INDEX_W + 1;

  // ---------------------------------------------------------------------------
  // Beat placement
  // ---------------------------------------------------------------------------
  // Three beat-wide RAMs of 128 rows fill twelve 128x64 register files with no
  // spare row. Slot s of third t = s[7:6] keeps beat h in RAM (t + h) mod 3 at
  // row {h, s[5:0]}, so the two beats of a slot are always in different RAMs
  // and a whole line is read in one cycle.
  function automatic logic [1:0] group_of(input logic [1:0] third, input logic half);
    logic [2:0] sum;
    sum = {1'b0, third} + {2'b0, half};
    return (sum == 3'd3) ? 2'd0 : sum[1:0];
  endfunction

  logic [          1:0]                write_group;
  logic [          1:0]                read_third;
  logic [          1:0]                read_third_q;
  logic [GROUP_NUM-1:0][BEAT_BITS-1:0] group_rdata;

  assign write_group = group_of(rid_fill_slot[SLOT_W-1-:2], rid_fill_half);
  assign read_third  = data_fill_slot[SLOT_W-1-:2];

  for (genvar g = 0; g < GROUP_NUM; g++) begin : g_group
    logic             read_half;
    logic [ROW_W-1:0] read_row;

    // The RAM holds beat 1 of the read slot when it follows the slot's third
    assign read_half = (read_third != 2'(g));
    assign read_row  = {read_half, data_fill_slot[INDEX_W-1:0]};

    vgm_ram_1r1w #(
        .DEPTH(2 * GROUP_SLOTS),
        .WIDTH(BEAT_BITS),
        .HOLD (1'b0)
    ) u_group_ram (
        .clk      (clk),
        .rst_n    (rst_n),
        .ram_we   (rid_fill_we && (write_group == 2'(g))),
        .ram_waddr({rid_fill_half, rid_fill_slot[INDEX_W-1:0]}),
        .ram_wdata(rid_fill_wdata),
        .ram_re   (data_fill_re),
        .ram_raddr(read_row),
        .ram_rdata(group_rdata[g])
    );
  end

  // ---------------------------------------------------------------------------
  // Line assembly
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (data_fill_re) begin
      read_third_q <= read_third;
    end
  end

  assign fill_data_rdata = {
    group_rdata[group_of(read_third_q, 1'b1)], group_rdata[group_of(read_third_q, 1'b0)]
  };

endmodule

// =============================================================================
// vgm_cache_fill_buffer.sv : 320 fill slots of one line each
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

  localparam int unsigned GROUP_SLOTS = 64;
  localparam int unsigned GROUP_NUM = SLOT_NUM / GROUP_SLOTS;  // 5
  localparam int unsigned GROUP_W = SLOT_W - $clog2(GROUP_SLOTS);
  localparam int unsigned INDEX_W = $clog2(GROUP_SLOTS);
  localparam int unsigned ROW_W = INDEX_W + 1;

  // ---------------------------------------------------------------------------
  // Beat placement
  // ---------------------------------------------------------------------------
  // Five beat-wide RAMs of 128 rows fill twenty 128x64 register files with no
  // spare row. Slot s of group t = s[8:6] keeps beat h in RAM (t + h) mod 5 at
  // row {h, s[5:0]}, so the two beats of a slot are always in different RAMs
  // and a whole line is read in one cycle.
  function automatic logic [GROUP_W-1:0] group_of(input logic [GROUP_W-1:0] group,
                                                  input logic half);
    logic [GROUP_W:0] sum;
    sum = {1'b0, group} + (GROUP_W + 1)'(half);
    return (sum >= (GROUP_W + 1)'(GROUP_NUM)) ? '0 : sum[GROUP_W-1:0];
  endfunction

  logic [  GROUP_W-1:0]                write_group;
  logic [  GROUP_W-1:0]                read_group;
  logic [  GROUP_W-1:0]                read_group_q;
  logic [GROUP_NUM-1:0][BEAT_BITS-1:0] group_rdata;

  assign write_group = group_of(rid_fill_slot[SLOT_W-1-:GROUP_W], rid_fill_half);
  assign read_group  = data_fill_slot[SLOT_W-1-:GROUP_W];

  for (genvar g = 0; g < GROUP_NUM; g++) begin : g_group
    logic             read_half;
    logic [ROW_W-1:0] read_row;

    // The RAM holds beat 1 of the read slot when it follows the slot's group
    assign read_half = (read_group != GROUP_W'(g));
    assign read_row  = {read_half, data_fill_slot[INDEX_W-1:0]};

    vgm_ram_1r1w #(
        .DEPTH(2 * GROUP_SLOTS),
        .WIDTH(BEAT_BITS),
        .HOLD (1'b0)
    ) u_group_ram (
        .clk      (clk),
        .rst_n    (rst_n),
        .ram_we   (rid_fill_we && (write_group == GROUP_W'(g))),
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
      read_group_q <= read_group;
    end
  end

  assign fill_data_rdata = {
    group_rdata[group_of(read_group_q, 1'b1)], group_rdata[group_of(read_group_q, 1'b0)]
  };

endmodule

// =============================================================================
// vgm_cache_column_write.sv : lanes to the columns of a four-wide queue
// =============================================================================
module vgm_cache_column_write
  import vgm_cache_pkg::*;
#(
    parameter type entry_t = logic
) (
    input  logic   [BANK_NUM-1:0]             lane_valid,
    input  logic   [BANK_NUM-1:0][BANK_W-1:0] lane_rank,
    input  entry_t [BANK_NUM-1:0]             lane_entry,
    input  logic   [  BANK_W-1:0]             write_column,
    output logic   [BANK_NUM-1:0]             column_we,
    output entry_t [BANK_NUM-1:0]             column_entry
);

  // The valid lanes of a cycle take consecutive queue positions from the write
  // pointer in rank order. Column j therefore takes the lane whose rank is j
  // less the pointer's column, and at most one lane matches.
  always_comb begin
    for (int j = 0; j < BANK_NUM; j++) begin
      logic [BANK_W-1:0] rank;
      rank            = BANK_W'(j) - write_column;
      column_we[j]    = 1'b0;
      column_entry[j] = '0;
      for (int b = 0; b < BANK_NUM; b++) begin
        if (lane_valid[b] && (lane_rank[b] == rank)) begin
          column_we[j]    = 1'b1;
          column_entry[j] = column_entry[j] | lane_entry[b];
        end
      end
    end
  end

endmodule

// =============================================================================
// vgm_coord_cells.sv : cell queue read by the W and the U, V steppers
// =============================================================================
module vgm_coord_cells
  import vgm_pkg::*;
  import vgm_coord_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Setup
  input  logic                   setup_cell_push,
  input  cell_t                  setup_cell,
  output logic                   cell_push_ready,
  output logic  [CELL_CNT_W-1:0] cell_setup_count,

  // W steppers and pair issue, in cell order
  output logic  cell_w_valid,
  output cell_t cell_w_head,
  input  logic  w_cell_pop,
  input  logic  w_cell_unused, // the popped cell issued no pair

  // U and V steppers, UV_LAG advances behind
  input  logic                     uv_cell_load,
  output cell_step_t [NUM_QTY-1:0] cell_uv_step
);

  // A cell stays until the U and V steppers have loaded the next one. The two
  // entries beyond CELL_DEPTH hold the cells that the W steppers have passed
  // and the U and V steppers still read. A cell dropped before its first pair
  // is skipped by the U and V side and freed at once.
  localparam int unsigned PTR_W = CELL_PTR_W;

  cell_t                  slot_q     [CELL_SLOTS];
  logic  [CELL_SLOTS-1:0] full_q;
  logic  [CELL_SLOTS-1:0] dropped_q;
  logic  [     PTR_W-1:0] write_q;
  logic  [     PTR_W-1:0] w_ptr_q;
  logic  [     PTR_W-1:0] uv_ptr_q;
  logic  [     PTR_W-1:0] uv_cur_q;
  logic                   uv_holds_q;
  logic  [CELL_CNT_W-1:0] w_count_q;
  logic  [       PTR_W:0] used;
  logic  [     PTR_W-1:0] uv_sel;
  logic  [CELL_SLOTS-1:0] uv_passed;
  logic                   skip;

  function automatic logic [PTR_W-1:0] next_slot(input logic [PTR_W-1:0] slot);
    return (slot == PTR_W'(CELL_SLOTS - 1)) ? '0 : slot + 1'b1;
  endfunction

  // A pointer past the last slot, possible only at power-up, reads as an
  // empty slot and writes nothing, because Verilator writes such an index
  // past a packed array
  function automatic logic slot_exists(input logic [PTR_W-1:0] slot);
    return 32'(slot) < CELL_SLOTS;
  endfunction

  always_comb begin
    used = '0;
    for (int e = 0; e < CELL_SLOTS; e++) begin
      used = used + (PTR_W + 1)'(full_q[e]);
    end
  end

  // First cell at or after the U and V pointer that was not dropped
  always_comb begin
    logic [PTR_W-1:0] probe;
    logic             found;
    probe     = uv_ptr_q;
    uv_sel    = uv_ptr_q;
    uv_passed = '0;
    found     = 1'b0;
    for (int i = 0; i < CELL_SLOTS; i++) begin
      if (!found && slot_exists(probe) && full_q[probe] && !dropped_q[probe]) begin
        uv_sel = probe;
        found  = 1'b1;
      end else if (!found && slot_exists(probe)) begin
        uv_passed[probe] = 1'b1;
      end
      probe = next_slot(probe);
    end
  end

  assign skip = slot_exists(uv_ptr_q) && full_q[uv_ptr_q] && dropped_q[uv_ptr_q] && !uv_cell_load;
  assign cell_push_ready = !(slot_exists(write_q) && full_q[write_q]);
  assign cell_w_valid = (w_count_q != '0);
  assign cell_w_head = slot_q[w_ptr_q];
  assign cell_uv_step = slot_q[uv_sel].step;
  assign cell_setup_count = ((CELL_CNT_W + 1)'(used) > (CELL_CNT_W + 1)'(w_count_q) +
                             (CELL_CNT_W + 1)'(2)) ? CELL_CNT_W'(used - (PTR_W + 1)'(2)) : w_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_q     <= '0;
      dropped_q  <= '0;
      write_q    <= '0;
      w_ptr_q    <= '0;
      uv_ptr_q   <= '0;
      uv_cur_q   <= '0;
      uv_holds_q <= 1'b0;
      w_count_q  <= '0;
    end else begin
      w_count_q <= w_count_q + CELL_CNT_W'(setup_cell_push) - CELL_CNT_W'(w_cell_pop);
      if (setup_cell_push) begin
        write_q <= next_slot(write_q);
      end
      if (setup_cell_push && slot_exists(write_q)) begin
        full_q[write_q]    <= 1'b1;
        dropped_q[write_q] <= 1'b0;
      end
      if (w_cell_pop) begin
        w_ptr_q <= next_slot(w_ptr_q);
        if (w_cell_unused && slot_exists(w_ptr_q)) begin
          dropped_q[w_ptr_q] <= 1'b1;
        end
      end

      // The U and V side loads the next live cell and frees its previous one
      // and the dropped cells before it
      if (uv_cell_load) begin
        for (int e = 0; e < CELL_SLOTS; e++) begin
          if ((uv_holds_q && (PTR_W'(e) == uv_cur_q)) || uv_passed[e]) begin
            full_q[e] <= 1'b0;
          end
        end
        uv_cur_q   <= uv_sel;
        uv_holds_q <= 1'b1;
        uv_ptr_q   <= next_slot(uv_sel);
      end else if (skip) begin
        // Free the held cell with the skipped one, since the W side has
        // passed both. Keeping it would leave a hole behind it that the
        // write pointer cannot reach, and the queue would hold fewer cells
        // than the setup counts on.
        if (uv_holds_q && slot_exists(uv_cur_q)) begin
          full_q[uv_cur_q] <= 1'b0;
        end
        if (slot_exists(uv_ptr_q)) begin
          full_q[uv_ptr_q] <= 1'b0;
        end
        uv_holds_q <= 1'b0;
        uv_ptr_q   <= next_slot(uv_ptr_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (setup_cell_push && slot_exists(write_q)) begin
      slot_q[write_q] <= setup_cell;
    end
  end

endmodule

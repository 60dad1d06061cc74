// =============================================================================
// vgm_ram_asap7_tb.sv : synthesis RAM wrappers against the behavioral ones
// =============================================================================
module vgm_ram_asap7_tb #(
  parameter  int unsigned DEPTH    = 256,
  parameter  int unsigned WIDTH    = 64,
  parameter  bit          TWO_PORT = 1'b0,
  parameter  int unsigned CYCLES   = 20000,
  localparam int unsigned AW       = (DEPTH > 1) ? $clog2(DEPTH) : 1
);

  logic                    clk = 1'b0;
  logic                    rst_n = 1'b0;
  logic                    en;
  logic                    we;
  logic                    re;
  logic        [   AW-1:0] addr;
  logic        [   AW-1:0] raddr;
  logic        [WIDTH-1:0] wdata;
  logic        [WIDTH-1:0] ref_rdata;
  logic        [WIDTH-1:0] dut_rdata;
  bit                      known = 1'b0;
  int unsigned             errors = 0;
  int unsigned             checks = 0;

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Reference and design
  // ---------------------------------------------------------------------------
  if (TWO_PORT) begin : g_1r1w
    ref_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
    ) u_ref (
      .clk      (clk),
      .rst_n    (rst_n),
      .ram_we   (we),
      .ram_waddr(addr),
      .ram_wdata(wdata),
      .ram_re   (re),
      .ram_raddr(raddr),
      .ram_rdata(ref_rdata)
    );

    vgm_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
    ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .ram_we   (we),
      .ram_waddr(addr),
      .ram_wdata(wdata),
      .ram_re   (re),
      .ram_raddr(raddr),
      .ram_rdata(dut_rdata)
    );
  end else begin : g_1p
    ref_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
    ) u_ref (
      .clk      (clk),
      .rst_n    (rst_n),
      .ram_en   (en),
      .ram_we   (we),
      .ram_addr (addr),
      .ram_wdata(wdata),
      .ram_rdata(ref_rdata)
    );

    vgm_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
    ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .ram_en   (en),
      .ram_we   (we),
      .ram_addr (addr),
      .ram_wdata(wdata),
      .ram_rdata(dut_rdata)
    );
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // Addresses cluster on a few words now and then, so that reads often meet
  // the word written in the same cycle.
  function automatic logic [AW-1:0] pick_addr();
    if ($urandom_range(3) == 0) begin
      return AW'($urandom_range(3));
    end
    return AW'($urandom_range(DEPTH - 1));
  endfunction

  function automatic logic [WIDTH-1:0] pick_data();
    logic [WIDTH-1:0] value = '0;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      value = (value << 32) | WIDTH'($urandom());
    end
    return value;
  endfunction

  initial begin
    en    = 1'b0;
    we    = 1'b0;
    re    = 1'b0;
    addr  = '0;
    raddr = '0;
    wdata = '0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    // Fill, so that no read returns an unwritten word
    for (int unsigned row = 0; row < DEPTH; row++) begin
      @(negedge clk);
      en    = 1'b1;
      we    = 1'b1;
      addr  = AW'(row);
      wdata = pick_data();
    end

    // Reset in mid-traffic, which leaves the read word unknown until the next
    // read
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      rst_n = !((cycle >= CYCLES / 2) && (cycle < CYCLES / 2 + 3));
      en    = ($urandom_range(3) != 0);
      we    = ($urandom_range(2) == 0);
      re    = ($urandom_range(2) != 0);
      addr  = pick_addr();
      raddr = pick_addr();
      wdata = pick_data();
    end

    @(negedge clk);
    en = 1'b0;
    we = 1'b0;
    re = 1'b0;
    repeat (4) @(negedge clk);

    if (errors == 0 && checks > CYCLES / 4) begin
      $display("PASS %s %0dx%0d, %0d checks compared", TWO_PORT ? "1r1w" : "1p", DEPTH, WIDTH,
               checks);
    end else begin
      $display("FAIL %s %0dx%0d, %0d mismatches in %0d checks", TWO_PORT ? "1r1w" : "1p", DEPTH,
               WIDTH, errors, checks);
    end
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Check
  // ---------------------------------------------------------------------------
  // Compared every cycle once a read has completed, so idle and write cycles
  // also check that the read word is held.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known <= 1'b0;
    end else if ((TWO_PORT && re) || (!TWO_PORT && en && !we)) begin
      known <= 1'b1;
    end
  end

  always @(negedge clk) begin
    if (known && rst_n) begin
      checks++;
      if (dut_rdata !== ref_rdata) begin
        errors++;
        if (errors <= 5) begin
          $display("mismatch at %0t: expected %h, got %h", $time, ref_rdata, dut_rdata);
        end
      end
    end
  end

endmodule

// Random traffic on one kt_ram_1p, checked against a reference array
module kt_ram_1p_exerciser #(
  parameter int unsigned DEPTH  = 256,
  parameter int unsigned WIDTH  = 32,
  parameter int unsigned CYCLES = 4000
) (
  input  logic        clk_i,
  input  logic        start_i,
  output logic        done_o,
  output int unsigned checks_o,
  output int unsigned errors_o
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;
  logic [ WIDTH-1:0] reference      [DEPTH];
  bit                written        [DEPTH];
  logic [ WIDTH-1:0] expected;
  bit                expected_known;

  kt_ram_1p #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
  ) u_dut (
    .clk_i  (clk_i),
    .en_i   (en),
    .we_i   (we),
    .addr_i (addr),
    .wdata_i(wdata),
    .rdata_o(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int unsigned index = 0; index < WIDTH; index++) begin
      word[index] = 1'($urandom());
    end
    return word;
  endfunction

  // Half the accesses go to a window of 16 words, so reads often find recent writes.
  function automatic logic [ADDR_W-1:0] random_address(int unsigned window);
    if ($urandom_range(1) == 0) return ADDR_W'($urandom_range(DEPTH - 1));
    return ADDR_W'((window + $urandom_range(15)) % DEPTH);
  endfunction

  // effects of the access taken at the last rising edge
  task automatic update_reference();
    if (en && !we) begin
      expected       = reference[addr];
      expected_known = written[addr];
    end else if (en) begin
      expected_known  = 1'b0;
      reference[addr] = wdata;
      written[addr]   = 1'b1;
    end
  endtask

  task automatic check_output();
    if (expected_known) begin
      checks_o++;
      if (rdata !== expected) begin
        errors_o++;
        $error("%m: read data %h, expected %h", rdata, expected);
      end
    end
  endtask

  initial begin
    int unsigned window;

    done_o         = 1'b0;
    checks_o       = 0;
    errors_o       = 0;
    expected_known = 1'b0;
    en             = 1'b0;
    we             = 1'b0;
    addr           = '0;
    wdata          = '0;
    wait (start_i);

    // fill
    for (int unsigned word = 0; word < DEPTH; word++) begin
      @(negedge clk_i);
      update_reference();
      check_output();
      en    = 1'b1;
      we    = 1'b1;
      addr  = ADDR_W'(word);
      wdata = random_word();
    end

    // random traffic with idle cycles, one window move per 64 cycles
    window = 0;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk_i);
      update_reference();
      check_output();
      if (cycle % 64 == 0) window = $urandom_range(DEPTH - 1);
      en    = $urandom_range(2) != 0;
      we    = $urandom_range(2) == 0;
      addr  = random_address(window);
      wdata = random_word();
    end

    @(negedge clk_i);
    update_reference();
    check_output();
    en = 1'b0;
    @(negedge clk_i);
    update_reference();
    check_output();
    done_o = 1'b1;
  end

endmodule

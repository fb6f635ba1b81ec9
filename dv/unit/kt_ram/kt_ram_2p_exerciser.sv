// Random traffic on both ports of one kt_ram_2p, checked against a reference array
module kt_ram_2p_exerciser #(
  parameter int unsigned DEPTH  = 512,
  parameter int unsigned WIDTH  = 16,
  parameter int unsigned CYCLES = 4000
) (
  input  logic        clk_i,
  input  logic        start_i,
  output logic        done_o,
  output int unsigned checks_o,
  output int unsigned errors_o
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned PORTS = 2;

  typedef struct {
    logic              en;
    logic              we;
    logic [ADDR_W-1:0] addr;
    logic [WIDTH-1:0]  wdata;
  } op_t;

  op_t              op            [PORTS];
  logic [WIDTH-1:0] rdata         [PORTS];
  logic [WIDTH-1:0] reference     [DEPTH];
  bit               written       [DEPTH];
  logic [WIDTH-1:0] expected      [PORTS];
  bit               expected_known[PORTS];

  kt_ram_2p #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
  ) u_dut (
    .clk_i    (clk_i),
    .a_en_i   (op[0].en),
    .a_we_i   (op[0].we),
    .a_addr_i (op[0].addr),
    .a_wdata_i(op[0].wdata),
    .a_rdata_o(rdata[0]),
    .b_en_i   (op[1].en),
    .b_we_i   (op[1].we),
    .b_addr_i (op[1].addr),
    .b_wdata_i(op[1].wdata),
    .b_rdata_o(rdata[1])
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

  task automatic drive_idle();
    for (int port = 0; port < PORTS; port++) begin
      op[port].en    = 1'b0;
      op[port].we    = 1'b0;
      op[port].addr  = '0;
      op[port].wdata = '0;
    end
  endtask

  // effects of the accesses taken at the last rising edge
  task automatic update_reference();
    for (int port = 0; port < PORTS; port++) begin
      if (op[port].en && !op[port].we) begin
        expected[port]       = reference[op[port].addr];
        expected_known[port] = written[op[port].addr];
      end else if (op[port].en) begin
        expected_known[port] = 1'b0;
      end
    end
    for (int port = 0; port < PORTS; port++) begin
      if (op[port].en && op[port].we) begin
        reference[op[port].addr] = op[port].wdata;
        written[op[port].addr]   = 1'b1;
      end
    end
  endtask

  task automatic check_outputs();
    for (int port = 0; port < PORTS; port++) begin
      if (expected_known[port]) begin
        checks_o++;
        if (rdata[port] !== expected[port]) begin
          errors_o++;
          $error("%m port %0d: read data %h, expected %h", port, rdata[port], expected[port]);
        end
      end
    end
  endtask

  initial begin
    int unsigned window;

    done_o         = 1'b0;
    checks_o       = 0;
    errors_o       = 0;
    expected_known = '{default: 1'b0};
    drive_idle();
    wait (start_i);

    // fill: port A the even words, port B the odd ones
    for (int unsigned word = 0; word < DEPTH; word += PORTS) begin
      @(negedge clk_i);
      update_reference();
      check_outputs();
      for (int port = 0; port < PORTS; port++) begin
        op[port].en    = word + port < DEPTH;
        op[port].we    = 1'b1;
        op[port].addr  = ADDR_W'(word + port);
        op[port].wdata = random_word();
      end
    end

    // random traffic with idle cycles, one window move per 64 cycles
    window = 0;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk_i);
      update_reference();
      check_outputs();
      if (cycle % 64 == 0) window = $urandom_range(DEPTH - 1);
      for (int port = 0; port < PORTS; port++) begin
        op[port].en    = $urandom_range(2) != 0;
        op[port].we    = $urandom_range(2) == 0;
        op[port].addr  = random_address(window);
        op[port].wdata = random_word();
      end
      // the callers never put a write and another access on one word
      if (op[0].en && op[1].en && (op[0].we || op[1].we) && op[0].addr == op[1].addr) begin
        op[1].en = 1'b0;
      end
    end

    @(negedge clk_i);
    update_reference();
    check_outputs();
    drive_idle();
    @(negedge clk_i);
    update_reference();
    check_outputs();
    done_o = 1'b1;
  end

endmodule

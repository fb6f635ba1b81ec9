// Testbench of the RAM wrappers and the reset synchronizer
module tb_kt_ram;

  localparam realtime PERIOD = 10.417ns;
  localparam int unsigned RAMS = 10;
  localparam int unsigned CYCLES_MAX = 200_000;

  logic                   clk;
  logic                   start = 1'b0;
  logic        [RAMS-1:0] done;
  int unsigned            ram_checks   [RAMS];
  int unsigned            ram_errors   [RAMS];
  int unsigned            checks = 0;
  int unsigned            errors = 0;

  initial begin
    clk = 1'b0;
    forever begin
      #(PERIOD / 2);
      clk = ~clk;
    end
  end

  // fine table, stream FIFO, two rows, padded narrow words, flops
  kt_ram_2p_exerciser #(
    .DEPTH(512),
    .WIDTH(16)
  ) u_2p_512x16 (
    .clk_i   (clk),
    .start_i (start),
    .done_o  (done[0]),
    .checks_o(ram_checks[0]),
    .errors_o(ram_errors[0])
  );
  kt_ram_2p_exerciser #(
    .DEPTH(256),
    .WIDTH(128)
  ) u_2p_256x128 (
    .clk_i   (clk),
    .start_i (start),
    .done_o  (done[1]),
    .checks_o(ram_checks[1]),
    .errors_o(ram_errors[1])
  );
  kt_ram_2p_exerciser #(
    .DEPTH(1500),
    .WIDTH(40)
  ) u_2p_1500x40 (
    .clk_i   (clk),
    .start_i (start),
    .done_o  (done[2]),
    .checks_o(ram_checks[2]),
    .errors_o(ram_errors[2])
  );
  kt_ram_2p_exerciser #(
    .DEPTH(100),
    .WIDTH(64)
  ) u_2p_100x64 (
    .clk_i   (clk),
    .start_i (start),
    .done_o  (done[3]),
    .checks_o(ram_checks[3]),
    .errors_o(ram_errors[3])
  );
  kt_ram_2p_exerciser #(
    .DEPTH(700),
    .WIDTH(12)
  ) u_2p_700x12 (
    .clk_i   (clk),
    .start_i (start),
    .done_o  (done[4]),
    .checks_o(ram_checks[4]),
    .errors_o(ram_errors[4])
  );
  kt_ram_2p_exerciser #(
    .DEPTH(64),
    .WIDTH(16)
  ) u_2p_64x16 (
    .clk_i   (clk),
    .start_i (start),
    .done_o  (done[5]),
    .checks_o(ram_checks[5]),
    .errors_o(ram_errors[5])
  );

  // histogram, two rows, narrow words, flops
  kt_ram_1p_exerciser #(
    .DEPTH(256),
    .WIDTH(21)
  ) u_1p_256x21 (
    .clk_i   (clk),
    .start_i (start),
    .done_o  (done[6]),
    .checks_o(ram_checks[6]),
    .errors_o(ram_errors[6])
  );
  kt_ram_1p_exerciser #(
    .DEPTH(2048),
    .WIDTH(16)
  ) u_1p_2048x16 (
    .clk_i   (clk),
    .start_i (start),
    .done_o  (done[7]),
    .checks_o(ram_checks[7]),
    .errors_o(ram_errors[7])
  );
  kt_ram_1p_exerciser #(
    .DEPTH(512),
    .WIDTH(36)
  ) u_1p_512x36 (
    .clk_i   (clk),
    .start_i (start),
    .done_o  (done[8]),
    .checks_o(ram_checks[8]),
    .errors_o(ram_errors[8])
  );
  kt_ram_1p_exerciser #(
    .DEPTH(32),
    .WIDTH(8)
  ) u_1p_32x8 (
    .clk_i   (clk),
    .start_i (start),
    .done_o  (done[9]),
    .checks_o(ram_checks[9]),
    .errors_o(ram_errors[9])
  );

  // reset synchronizer
  logic rst_n_in = 1'b0;
  logic rst_n_out;

  kt_rst_sync u_rst_sync (
    .clk_i (clk),
    .rst_ni(rst_n_in),
    .rst_no(rst_n_out)
  );

  task automatic expect_reset(logic value, string what);
    checks++;
    if (rst_n_out !== value) begin
      errors++;
      $error("reset synchronizer: rst_no is %b %s, expected %b", rst_n_out, what, value);
    end
  endtask

  // Release rst_ni at a random sixteenth of a cycle, away from the edges, and count the edges
  // until rst_no rises. Then pull rst_ni low in mid-cycle, which must reach rst_no at once.
  task automatic reset_cycle();
    int unsigned offset;

    @(posedge clk);
    offset = $urandom_range(2, 14);
    repeat (offset) #(PERIOD / 16);
    rst_n_in = 1'b1;
    #1ps;
    expect_reset(1'b0, "right after release");
    @(posedge clk);
    #1ps;
    expect_reset(1'b0, "after the first edge");
    @(posedge clk);
    #1ps;
    expect_reset(1'b1, "after the second edge");
    repeat ($urandom_range(3)) @(posedge clk);
    repeat (offset) #(PERIOD / 16);
    rst_n_in = 1'b0;
    #1ps;
    expect_reset(1'b0, "right after assertion");
    #(PERIOD * 0.05);
    rst_n_in = $urandom_range(1) == 1;
    @(posedge clk);
    #1ps;
    expect_reset(1'b0, "at the edge after a short reset pulse");
    rst_n_in = 1'b0;
  endtask

  initial begin
    bit timed_out;

    #(PERIOD * 2.3);
    expect_reset(1'b0, "in reset");
    repeat (20) reset_cycle();

    start     = 1'b1;
    timed_out = 1'b1;
    for (int unsigned cycle = 0; cycle < CYCLES_MAX; cycle++) begin
      @(posedge clk);
      if (&done) begin
        timed_out = 1'b0;
        break;
      end
    end
    if (timed_out) begin
      errors++;
      $error("watchdog: RAM traffic not done after %0d cycles", CYCLES_MAX);
    end

    // every RAM must have checked a fair share of reads
    for (int ram = 0; ram < RAMS; ram++) begin
      if (ram_checks[ram] < 1000) begin
        errors++;
        $error("RAM %0d made only %0d checks", ram, ram_checks[ram]);
      end
      checks += ram_checks[ram];
      errors += ram_errors[ram];
    end

    $display("RESULT kt_ram checks=%0d errors=%0d", checks, errors);
    $finish;
  end

endmodule

// Unit test of stn_ram_1p and stn_ram_2p at the project's sizes and at tiling corner cases.
module tb_stn_ram;

  localparam int unsigned AGENTS = 10;

  // Sizes that land on one macro, on rows and columns of macros, and in flops
  localparam int unsigned DEPTH_1P[5] = '{1536, 768, 96, 1536, 40};
  localparam int unsigned WIDTH_1P[5] = '{12, 10, 80, 80, 7};
  localparam int unsigned DEPTH_2P[5] = '{64, 1536, 32, 40, 128};
  localparam int unsigned WIDTH_2P[5] = '{80, 10, 10, 10, 40};
  localparam bit MASK_2P[5] = '{1'b0, 1'b1, 1'b1, 1'b0, 1'b0};

  logic                     clk;
  logic        [AGENTS-1:0] done;
  int unsigned              passed[AGENTS];
  int unsigned              failed[AGENTS];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  for (genvar i = 0; i < 5; i++) begin : g_1p
    ram_1p_agent #(
        .DEPTH (DEPTH_1P[i]),
        .WIDTH (WIDTH_1P[i]),
        .INJECT(i == 0)
    ) u_agent (
        .clk   (clk),
        .done  (done[i]),
        .passed(passed[i]),
        .failed(failed[i])
    );
  end

  for (genvar i = 0; i < 5; i++) begin : g_2p
    ram_2p_agent #(
        .DEPTH   (DEPTH_2P[i]),
        .WIDTH   (WIDTH_2P[i]),
        .BIT_MASK(MASK_2P[i]),
        .INJECT  (i == 3)
    ) u_agent (
        .clk   (clk),
        .done  (done[5+i]),
        .passed(passed[5+i]),
        .failed(failed[5+i])
    );
  end

  initial begin
    int unsigned total_passed;
    int unsigned total_failed;

    wait (&done);
    total_passed = 0;
    total_failed = 0;
    for (int i = 0; i < 5; i++) begin
      $display("stn_ram_1p %0dx%0d: %0d passed, %0d failed", DEPTH_1P[i], WIDTH_1P[i], passed[i],
               failed[i]);
    end
    for (int i = 0; i < 5; i++) begin
      $display("stn_ram_2p %0dx%0d bit mask %0d: %0d passed, %0d failed", DEPTH_2P[i], WIDTH_2P[i],
               MASK_2P[i], passed[5+i], failed[5+i]);
    end
    for (int i = 0; i < AGENTS; i++) begin
      total_passed += passed[i];
      total_failed += failed[i];
    end
    $display("tb_stn_ram: %0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0 || total_passed == 0) begin
      $fatal(1, "tb_stn_ram failed");
    end
    $finish;
  end

endmodule

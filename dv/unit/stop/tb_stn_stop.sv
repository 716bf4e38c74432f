// Unit testbench of stn_stop against an independent model of the stop rules and output.
module tb_stn_stop;

  import stn_pkg::*;
  import stn_stop_tb_pkg::*;

  localparam int unsigned CLK_PERIOD = 16;

  // CLOCK
  logic clk = 1'b0;

  always #(CLK_PERIOD / 2) clk = !clk;

  // UNIT
  stn_stop_if bus (.clk(clk));

  stn_stop u_dut (
      .i_clk          (clk),
      .i_rst_n        (bus.rst_n),
      .i_hd_valid     (bus.hd_valid),
      .i_hd_buf       (bus.hd_buf),
      .i_hd_row       (bus.hd_row),
      .i_hd_bank      (bus.hd_bank),
      .i_hd_bit       (bus.hd_bit),
      .i_hd_changed   (bus.hd_changed),
      .o_buf_free     (bus.buf_free),
      .i_alloc        (bus.alloc),
      .i_alloc_buf    (bus.alloc_buf),
      .i_abort_done   (bus.abort_done),
      .i_abort_buf    (bus.abort_buf),
      .i_hi_done      (bus.hi_done),
      .i_hi_buf       (bus.hi_buf),
      .i_hi_h         (bus.hi_h),
      .i_k            (bus.k),
      .i_f            (bus.f),
      .i_crc_len      (bus.crc_len),
      .i_crc_poly     (bus.crc_poly),
      .i_crc_stop     (bus.crc_stop),
      .i_sign_count   (bus.sign_count),
      .i_iter_limit   (bus.iter_limit),
      .o_verdict_valid(bus.verdict_valid),
      .o_verdict_h    (bus.verdict_h),
      .o_verdict_buf  (bus.verdict_buf),
      .o_verdict_stop (bus.verdict_stop),
      .o_verdict_crc  (bus.verdict_crc),
      .o_sign_due     (bus.sign_due),
      .i_out_start    (bus.out_start),
      .i_out_buf      (bus.out_buf),
      .i_out_k        (bus.out_k),
      .i_out_f        (bus.out_f),
      .o_out_valid    (bus.out_valid),
      .i_out_ready    (bus.out_ready),
      .o_out_data     (bus.out_data),
      .o_out_last     (bus.out_last),
      .o_out_done     (bus.out_done),
      .o_acc_hard_wr  (bus.acc_hard_wr),
      .o_acc_sweep_rd (bus.acc_sweep_rd),
      .o_acc_out_rd   (bus.acc_out_rd)
  );

  // ACCESS STROBES AGAINST THE RAM PINS
  logic [1:0][LANES-1:0] ram_rd;
  logic [1:0][LANES-1:0] ram_wr;

  for (genvar b = 0; b < 2; b++) begin : g_pin_buffer
    for (genvar bank = 0; bank < LANES; bank++) begin : g_pin_bank
      assign ram_rd[b][bank] = u_dut.g_buffer[b].g_bank[bank].u_ram.i_rd;
      assign ram_wr[b][bank] = u_dut.g_buffer[b].g_bank[bank].u_ram.i_wr;
    end
  end

  a_hard_write_strobes :
  assert property (@(posedge clk) bus.acc_hard_wr == (ram_wr[0] | ram_wr[1]) &&
      (ram_wr[0] & ram_wr[1]) == '0);

  a_read_strobes :
  assert property (@(posedge clk)
      32'(bus.acc_sweep_rd) + 32'(bus.acc_out_rd) == $countones(ram_rd));

  // SEQUENCE
  initial begin
    stop_env env;
    stop_tests tests;
    int unsigned seed;
    bus.rst_n = 1'b0;
    bus.hd_valid = 1'b0;
    bus.alloc = 1'b0;
    bus.abort_done = 1'b0;
    bus.hi_done = 1'b0;
    bus.out_start = 1'b0;
    bus.out_ready = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    env = new(bus, seed);
    tests = new(env);
    if ($test$plusargs("illegal_write")) begin
      tests.run_illegal_write();
      $display("illegal write: %0d passed, %0d failed", env.passed, env.failed);
    end else begin
      tests.run_all();
      $display("%0d passed, %0d failed", env.passed, env.failed);
    end
    $finish;
  end

endmodule

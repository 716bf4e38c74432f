// Permutation check with the ports of stn_qpp_check that answers anything within its latency.
module stn_qpp_check
  import stn_pkg::K_W;
  import stn_pkg::QPP_F_W;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_start,
    input  logic [    K_W-1:0] i_k,
    input  logic [QPP_F_W-1:0] i_f1,
    input  logic [QPP_F_W-1:0] i_f2,
    output logic               o_done,
    output logic               o_valid
);

  // The unit answers 12 cycles after its start. Here the answer comes 2 to 12
  // cycles after the start, and either verdict is possible.
  localparam int unsigned LATENCY = 12;
  localparam int unsigned COUNT_W = 4;

  (* anyseq *) logic answer;
  (* anyseq *) logic verdict;

  logic busy_r;
  logic [COUNT_W-1:0] count_r;
  logic done_r;
  logic valid_r;
  logic finish;

  assign finish = busy_r && (answer || count_r == COUNT_W'(LATENCY - 2));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      done_r <= 1'b0;
    end else begin
      done_r <= finish;
      if (!busy_r && i_start) begin
        busy_r <= 1'b1;
      end else if (finish) begin
        busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!busy_r) begin
      count_r <= '0;
    end else begin
      count_r <= count_r + 1'b1;
    end
    if (finish) begin
      valid_r <= verdict;
    end
  end

  logic unused;
  assign unused  = ^{i_k, i_f1, i_f2};
  assign o_done  = done_r;
  assign o_valid = valid_r;

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (!(i_start && busy_r));
    end
  end

endmodule

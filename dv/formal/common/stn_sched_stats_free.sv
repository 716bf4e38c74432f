// Access counters with the ports of stn_sched_stats, reduced to zero counts.
module stn_sched_stats
  import stn_pkg::*;
  import stn_sched_pkg::*;
(
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  acc_events_t                               i_acc,
    input  logic                                      i_load_start,
    input  logic                                      i_load_set,
    input  logic                                      i_decode_take,
    input  logic                                      i_decode_set,
    input  logic                                      i_decode_h_odd,
    input  logic                                      i_verdict_valid,
    input  logic                                      i_verdict_h_odd,
    input  logic                                      i_output_take,
    input  logic                                      i_report_take,
    input  logic                                      i_report_counted,
    output logic        [ACC_COUNTERS-1:0][ACC_W-1:0] o_access
);

  logic unused;
  assign unused = ^{i_clk, i_rst_n, i_acc, i_load_start, i_load_set, i_decode_take, i_decode_set,
                    i_decode_h_odd, i_verdict_valid, i_verdict_h_odd, i_output_take,
                    i_report_take, i_report_counted};
  assign o_access = '0;

endmodule

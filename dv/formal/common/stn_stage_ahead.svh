// Stage ages of the job path, read by the job-order proof (dv/formal/order/stn_order_formal.sv)
// and the cross-unit checker of the top-level testbench (dv/tb/stn_tb_invariants.sv). Both
// number the HOLDERS stages 0 dispatch, 1 load, 2 encode, 3 decode, 4 output, 5 report.
//
// AHEAD[a][b]: stage a holds an older job than stage b whenever both hold one. Older jobs sit
// further down the pipeline: output, decode, load, dispatch, with the encode stage beside load
// and decode. The report register keeps no place in the table.
localparam logic [HOLDERS-2:0][HOLDERS-2:0] AHEAD = '{
    // b = 4, 3, 2, 1, 0 for a = 4 .. 0
    5'b01011,  // output ahead of decode, load and dispatch
    5'b00011,  // decode ahead of load and dispatch
    5'b00001,  // encode ahead of dispatch
    5'b00001,  // load ahead of dispatch
    5'b00000
};

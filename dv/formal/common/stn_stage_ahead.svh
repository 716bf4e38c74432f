// AHEAD[a][b]: stage a holds an older job than stage b whenever both hold one. The stages
// are numbered 0 dispatch, 1 load, 2 encode, 3 decode, 4 output and 5 report, and the report
// register has no place in the table. Older jobs sit further down the pipeline (output,
// decode, load, dispatch), with the encode stage beside load and decode.
localparam logic [HOLDERS-2:0][HOLDERS-2:0] AHEAD = '{
    // b = 4, 3, 2, 1, 0 for a = 4 .. 0
    5'b01011,  // output ahead of decode, load and dispatch
    5'b00011,  // decode ahead of load and dispatch
    5'b00001,  // encode ahead of dispatch
    5'b00001,  // load ahead of dispatch
    5'b00000
};

// Signals between the stn_stop testbench classes and the unit.
interface stn_stop_if (
    input logic clk
);

  import stn_pkg::*;

  logic                         rst_n;

  // HARD-DECISION WRITES
  logic                         hd_valid;
  logic                         hd_buf;
  logic [ROW_W-1:0]             hd_row;
  logic [LANES-1:0][BANK_W-1:0] hd_bank;
  logic [LANES-1:0]             hd_bit;
  logic [LANES-1:0]             hd_changed;

  // OWNERSHIP
  logic [1:0]                   buf_free;
  logic                         alloc;
  logic                         alloc_buf;
  logic                         abort_done;
  logic                         abort_buf;

  // HALF-ITERATION END AND RULES
  logic                         hi_done;
  logic                         hi_buf;
  logic [HALF_W-1:0]            hi_h;
  logic [K_W-1:0]               k;
  logic [K_W-1:0]               f;
  logic [CRC_LEN_W-1:0]         crc_len;
  logic [CRC_MAX-1:0]           crc_poly;
  logic                         crc_stop;
  logic [SIGN_W-1:0]            sign_count;
  logic [ITER_W-1:0]            iter_limit;

  // VERDICTS
  logic                         verdict_valid;
  logic [HALF_W-1:0]            verdict_h;
  logic                         verdict_buf;
  stop_reason_e                 verdict_stop;
  crc_result_e                  verdict_crc;

  // OUTPUT
  logic                         out_start;
  logic                         out_buf;
  logic [K_W-1:0]               out_k;
  logic [K_W-1:0]               out_f;
  logic                         out_valid;
  logic                         out_ready;
  logic [AXI_DATA_W-1:0]        out_data;
  logic                         out_last;
  logic                         out_done;

  // SIGN RULE AHEAD AND ACCESS STROBES
  logic                         sign_due;
  logic [LANES-1:0]             acc_hard_wr;
  logic                         acc_sweep_rd;
  logic                         acc_out_rd;

endinterface

// Banked channel-LLR sets and in-place extrinsic memory of the decoder.
module stn_llrmem
  import stn_pkg::*;
(
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    // LOAD FROM RATE RECOVERY
    input  logic                                     i_load_set,
    input  logic       [      LANES-1:0]             i_ld1_valid,
    input  llr_field_e [      LANES-1:0]             i_ld1_field,
    input  logic       [      LANES-1:0][ ROW_W-1:0] i_ld1_row,
    input  logic       [      LANES-1:0][  CH_W-1:0] i_ld1_value,
    input  logic       [      LANES-1:0]             i_ld2_valid,
    input  logic       [      LANES-1:0][ ROW_W-1:0] i_ld2_row,
    input  logic       [      LANES-1:0][  CH_W-1:0] i_ld2_value,
    input  logic                                     i_tail_valid,
    input  logic       [ TAIL_IDX_W-1:0]             i_tail_index,
    input  logic       [       CH_W-1:0]             i_tail_value,
    // DECODE READS
    input  logic                                     i_dec_set,
    input  logic                                     i_rd_valid,
    input  logic                                     i_rd_interleave,
    input  logic       [      ROW_W-1:0]             i_rd_row,
    input  logic       [      ROW_W-1:0]             i_rd_row_nat,
    input  logic       [      LANES-1:0][BANK_W-1:0] i_rd_bank,
    input  logic                                     i_rd_extrinsic,
    output logic                                     o_rd_valid,
    output siso_in_t   [      LANES-1:0]             o_rd_data,
    // EXTRINSIC WRITES
    input  logic                                     i_wr_valid,
    input  logic       [      ROW_W-1:0]             i_wr_row,
    input  logic       [      LANES-1:0][BANK_W-1:0] i_wr_bank,
    input  extr_word_t [      LANES-1:0]             i_wr_data,
    output logic                                     o_wr_idle,
    output logic                                     o_hold_overflow,
    // TAIL VALUES OF THE DECODE SET
    output logic       [TAIL_VALUES-1:0][  CH_W-1:0] o_tail,
    // WRAPPER ENABLES, for the access counters
    output logic       [    2*LANES-1:0]             o_acc_llr_rd,
    output logic       [    2*LANES-1:0]             o_acc_llr_wr,
    output logic       [    2*LANES-1:0]             o_acc_extr_rd,
    output logic       [    2*LANES-1:0]             o_acc_extr_wr
);

  localparam int unsigned LLRMEM_RD_LATENCY = 2;
  localparam int unsigned SETS = 2;
  localparam int unsigned WORD1_W = 2 * CH_W;  // {parity-1, systematic}
  localparam int unsigned HALF_ROWS = SEG_MAX / 2;
  localparam int unsigned HALF_ADDR_W = ROW_W - 1;
  localparam logic [WORD1_W-1:0] SYS_MASK = {{CH_W{1'b0}}, {CH_W{1'b1}}};
  localparam logic [WORD1_W-1:0] PAR1_MASK = {{CH_W{1'b1}}, {CH_W{1'b0}}};

  // ACCEPTED ACCESSES
  logic             rd_en;
  logic             extr_rd_en;
  logic             wr_en;
  logic             tail_en;
  logic [LANES-1:0] ld1_en;
  logic [LANES-1:0] ld2_en;

  // Nothing is accepted while the reset is asserted
  assign rd_en = i_rst_n && i_rd_valid;
  assign wr_en = i_rst_n && i_wr_valid;
  assign tail_en = i_rst_n && i_tail_valid;
  assign ld1_en = i_rst_n ? i_ld1_valid : '0;
  assign ld2_en = i_rst_n ? i_ld2_valid : '0;

  // The first half-iteration of a job takes every extrinsic field as zero, so it reads none
  assign extr_rd_en = rd_en && i_rd_extrinsic;

  // LLR SETS
  logic [SETS-1:0][  LANES-1:0][WORD1_W-1:0] word1_rdata;
  logic [SETS-1:0][  LANES-1:0][   CH_W-1:0] word2_rdata;
  logic [SETS-1:0][2*LANES-1:0]              llr_rd_en;
  logic [SETS-1:0][2*LANES-1:0]              llr_wr_en;

  for (genvar s = 0; s < SETS; s++) begin : g_set
    for (genvar b = 0; b < LANES; b++) begin : g_bank
      logic               word1_rd;
      logic               word1_wr;
      logic [  ROW_W-1:0] word1_addr;
      logic [WORD1_W-1:0] word1_wmask;
      logic               word2_rd;
      logic               word2_wr;
      logic [  ROW_W-1:0] word2_addr;

      // Systematic and parity-1
      assign word1_rd = rd_en && i_dec_set == 1'(s);
      assign word1_wr = ld1_en[b] && i_load_set == 1'(s);
      assign word1_addr = word1_wr ? i_ld1_row[b] : i_rd_row;
      assign word1_wmask = i_ld1_field[b] == LLR_FIELD_SYS ? SYS_MASK : PAR1_MASK;
      assign llr_rd_en[s][b] = word1_rd;
      assign llr_wr_en[s][b] = word1_wr;

      stn_ram_1p #(
          .DEPTH(SEG_MAX),
          .WIDTH(WORD1_W)
      ) u_word1 (
          .i_clk  (i_clk),
          .i_rd   (word1_rd),
          .i_wr   (word1_wr),
          .i_addr (word1_addr),
          .i_wdata({i_ld1_value[b], i_ld1_value[b]}),
          .i_wmask(word1_wmask),
          .o_rdata(word1_rdata[s][b])
      );

      // Parity-2 is read by the second decoder only
      assign word2_rd = rd_en && i_rd_interleave && i_dec_set == 1'(s);
      assign word2_wr = ld2_en[b] && i_load_set == 1'(s);
      assign word2_addr = word2_wr ? i_ld2_row[b] : i_rd_row_nat;
      assign llr_rd_en[s][LANES+b] = word2_rd;
      assign llr_wr_en[s][LANES+b] = word2_wr;

      stn_ram_1p #(
          .DEPTH(SEG_MAX),
          .WIDTH(CH_W)
      ) u_word2 (
          .i_clk  (i_clk),
          .i_rd   (word2_rd),
          .i_wr   (word2_wr),
          .i_addr (word2_addr),
          .i_wdata(i_ld2_value[b]),
          .i_wmask({CH_W{1'b1}}),
          .o_rdata(word2_rdata[s][b])
      );
    end
  end

  // Reads go to the decode set and writes to the load set, so the sets share a strobe
  assign o_acc_llr_rd = llr_rd_en[0] | llr_rd_en[1];
  assign o_acc_llr_wr = llr_wr_en[0] | llr_wr_en[1];

  // TAIL REGISTERS
  logic [SETS-1:0][TAIL_VALUES-1:0][CH_W-1:0] tail_r;

  always_ff @(posedge i_clk) begin
    if (tail_en) begin
      tail_r[i_load_set][i_tail_index] <= i_tail_value;
    end
  end

  assign o_tail = tail_r[i_dec_set];

  // EXTRINSIC MEMORY
  logic [      LANES-1:0][1:0][EXTR_WORD_W-1:0] extr_rdata;
  logic [      LANES-1:0]                       hold_valid;
  logic [      LANES-1:0]                       overflow;
  logic                                         read_half;
  logic [HALF_ADDR_W-1:0]                       read_addr;
  logic                                         write_half;
  logic [      LANES-1:0][1:0]                  extr_half_rd;
  logic [      LANES-1:0][1:0]                  extr_half_wr;

  assign read_half  = i_rd_row[0];
  assign read_addr  = i_rd_row[ROW_W-1:1];
  assign write_half = i_wr_row[0];

  for (genvar b = 0; b < LANES; b++) begin : g_extr
    logic                   incoming;
    extr_word_t             incoming_data;
    logic                   hold_valid_r;
    logic       [ROW_W-1:0] hold_row_r;
    extr_word_t             hold_data_r;
    logic                   hold_go;
    logic                   incoming_go;
    logic                   incoming_wait;

    // Lane whose write lands in this bank
    always_comb begin
      incoming = 1'b0;
      incoming_data = '0;
      for (int unsigned t = 0; t < LANES; t++) begin
        if (i_wr_bank[t] == BANK_W'(b)) begin
          incoming = wr_en;
          incoming_data |= i_wr_data[t];
        end
      end
    end

    // A read owns its half-bank, the held write goes before a new one, and reset drops it
    assign hold_go = i_rst_n && hold_valid_r && !(extr_rd_en && read_half == hold_row_r[0]);
    assign incoming_go = incoming && !(extr_rd_en && read_half == write_half) &&
        !(hold_go && hold_row_r[0] == write_half);
    assign incoming_wait = incoming && !incoming_go;
    assign overflow[b] = incoming_wait && hold_valid_r && !hold_go;

    // A second collision drops the new write and is reported
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        hold_valid_r <= 1'b0;
      end else if (incoming_wait && !overflow[b]) begin
        hold_valid_r <= 1'b1;
      end else if (hold_go) begin
        hold_valid_r <= 1'b0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (incoming_wait && !overflow[b]) begin
        hold_row_r  <= i_wr_row;
        hold_data_r <= incoming_data;
      end
    end

    assign hold_valid[b] = hold_valid_r;

    for (genvar h = 0; h < 2; h++) begin : g_half
      logic                   half_rd;
      logic                   hold_wr;
      logic                   incoming_wr;
      logic [HALF_ADDR_W-1:0] half_addr;

      assign half_rd = extr_rd_en && read_half == 1'(h);
      assign hold_wr = hold_go && hold_row_r[0] == 1'(h);
      assign incoming_wr = incoming_go && write_half == 1'(h);
      assign extr_half_rd[b][h] = half_rd;
      assign extr_half_wr[b][h] = hold_wr || incoming_wr;

      always_comb begin
        if (half_rd) begin
          half_addr = read_addr;
        end else if (hold_wr) begin
          half_addr = hold_row_r[ROW_W-1:1];
        end else begin
          half_addr = i_wr_row[ROW_W-1:1];
        end
      end

      stn_ram_1p #(
          .DEPTH(HALF_ROWS),
          .WIDTH(EXTR_WORD_W)
      ) u_half (
          .i_clk  (i_clk),
          .i_rd   (half_rd),
          .i_wr   (hold_wr || incoming_wr),
          .i_addr (half_addr),
          .i_wdata(hold_wr ? hold_data_r : incoming_data),
          .i_wmask({EXTR_WORD_W{1'b1}}),
          .o_rdata(extr_rdata[b][h])
      );
    end
  end

  assign o_wr_idle = hold_valid == '0;
  assign o_acc_extr_rd = extr_half_rd;
  assign o_acc_extr_wr = extr_half_wr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_hold_overflow <= 1'b0;
    end else begin
      o_hold_overflow <= |overflow;
    end
  end

  // READ ROUTING
  logic                             read_valid_r;
  logic                             read_interleave_r;
  logic                             read_set_r;
  logic                             read_half_r;
  logic     [LANES-1:0][BANK_W-1:0] read_bank_r;
  siso_in_t [LANES-1:0]             read_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
    end else begin
      read_valid_r <= rd_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_en) begin
      read_interleave_r <= i_rd_interleave;
      read_set_r <= i_dec_set;
      read_half_r <= read_half;
      for (int unsigned t = 0; t < LANES; t++) begin
        read_bank_r[t] <= i_rd_interleave ? i_rd_bank[t] : BANK_W'(t);
      end
    end
  end

  for (genvar t = 0; t < LANES; t++) begin : g_lane
    logic       [WORD1_W-1:0] word1;
    extr_word_t               extr;

    assign word1 = word1_rdata[read_set_r][read_bank_r[t]];
    assign extr = extr_rdata[read_bank_r[t]][read_half_r];

    assign read_data[t].systematic = word1[CH_W-1:0];
    assign read_data[t].parity = read_interleave_r ? word2_rdata[read_set_r][t] :
        word1[WORD1_W-1:CH_W];
    assign read_data[t].apriori = extr.extrinsic;
    assign read_data[t].hard = extr.hard;
    assign read_data[t].decided = extr.decided;
  end

  logic rd_valid_r;
  siso_in_t [LANES-1:0] rd_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
    end else begin
      rd_valid_r <= read_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_valid_r) begin
      rd_data_r <= read_data;
    end
  end

  assign o_rd_valid = rd_valid_r;
  assign o_rd_data  = rd_data_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  function automatic logic banks_distinct(input logic [LANES-1:0][BANK_W-1:0] bank);
    for (int unsigned a = 0; a < LANES; a++) begin
      for (int unsigned c = a + 1; c < LANES; c++) begin
        if (bank[a] == bank[c]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  logic read_banks_distinct;
  logic write_banks_distinct;

  assign read_banks_distinct  = banks_distinct(i_rd_bank);
  assign write_banks_distinct = banks_distinct(i_wr_bank);

  a_read_banks_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_rd_valid && i_rd_interleave) || read_banks_distinct);

  a_write_banks_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_wr_valid || write_banks_distinct);

  a_no_hold_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) overflow == '0);

  a_load_set_not_decode_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_rd_valid && (i_ld1_valid != '0 || i_ld2_valid != '0 || i_tail_valid)) ||
      i_load_set != i_dec_set);

  a_tail_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_tail_valid || 32'(i_tail_index) < TAIL_VALUES);

  a_read_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid |-> ##LLRMEM_RD_LATENCY o_rd_valid);

  for (genvar b = 0; b < LANES; b++) begin : g_assert_bank
    a_word1_field :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_ld1_valid[b] || i_ld1_field[b] inside {LLR_FIELD_SYS, LLR_FIELD_PAR1});

    // The forward pass reads every row before the backward pass rewrites it
    a_read_misses_held_write :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(hold_valid[b] && i_rd_valid && i_rd_extrinsic && i_rd_row == g_extr[b].hold_row_r));
  end
`endif

endmodule

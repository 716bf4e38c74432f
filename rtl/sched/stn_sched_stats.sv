// Per-job SRAM access counters, attributed to the job and half-iteration that made each access.
module stn_sched_stats
  import stn_pkg::*;
  import stn_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // WRAPPER ENABLES
    input acc_events_t i_acc,

    // LOAD STAGE
    input logic i_load_start,
    input logic i_load_set,

    // DECODE STAGE
    input logic i_decode_take,
    input logic i_decode_set,
    input logic i_decode_h_odd,   // the running half-iteration is odd
    input logic i_verdict_valid,
    input logic i_verdict_h_odd,

    // OUTPUT STAGE AND REPORT
    input  logic                               i_output_take,
    input  logic                               i_report_take,
    input  logic                               i_report_counted,  // output-stage job, status OK
    output logic [ACC_COUNTERS-1:0][ACC_W-1:0] o_access
);

  localparam int unsigned INC_W = 4;  // accesses of one class in one cycle, at most 8
  localparam int unsigned ALL_INC_W = 7;  // all classes of one cycle
  localparam int unsigned HALF_COUNT_W = 17;  // one half-iteration, below 7K + 8U + 8 NW
  localparam int unsigned PARITY_SLOTS = 2;  // half-iterations h and h + 1
  localparam logic [ACC_W-1:0] ACC_FULL = '1;

  function automatic logic [INC_W-1:0] ones(input logic [BANK_WRAPPERS-1:0] bits);
    logic [INC_W-1:0] count;
    count = '0;
    for (int unsigned i = 0; i < BANK_WRAPPERS; i++) begin
      count = count + INC_W'(bits[i]);
    end
    return count;
  endfunction

  function automatic logic [ACC_W-1:0] sat_add(input logic [ACC_W-1:0] total,
                                               input logic [ACC_W-1:0] amount);
    logic [ACC_W:0] sum;
    sum = {1'b0, total} + {1'b0, amount};
    return sum[ACC_W] ? ACC_FULL : sum[ACC_W-1:0];
  endfunction

  // INPUT REGISTERS
  // Accesses and stage events pass one register together, so they stay in order
  acc_events_t acc_r;
  logic        load_start_r;
  logic        load_set_r;
  logic        decode_take_r;
  logic        decode_set_r;
  logic        decode_h_odd_r;
  logic        verdict_valid_r;
  logic        verdict_h_odd_r;
  logic        output_take_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r           <= '0;
      load_start_r    <= 1'b0;
      load_set_r      <= 1'b0;
      decode_take_r   <= 1'b0;
      decode_set_r    <= 1'b0;
      decode_h_odd_r  <= 1'b0;
      verdict_valid_r <= 1'b0;
      verdict_h_odd_r <= 1'b0;
      output_take_r   <= 1'b0;
    end else begin
      acc_r           <= i_acc;
      load_start_r    <= i_load_start;
      load_set_r      <= i_load_set;
      decode_take_r   <= i_decode_take;
      decode_set_r    <= i_decode_set;
      decode_h_odd_r  <= i_decode_h_odd;
      verdict_valid_r <= i_verdict_valid;
      verdict_h_odd_r <= i_verdict_h_odd;
      output_take_r   <= i_output_take;
    end
  end

  // The engines register their strobes, so those arrive a cycle late and skip acc_r
  acc_events_t acc;

  always_comb begin
    acc             = acc_r;
    acc.metric_rd   = i_acc.metric_rd;
    acc.metric_wr   = i_acc.metric_wr;
    acc.decided_rd  = i_acc.decided_rd;
    acc.decided_wr  = i_acc.decided_wr;
    acc.boundary_rd = i_acc.boundary_rd;
    acc.boundary_wr = i_acc.boundary_wr;
  end

  // INCREMENTS OF THIS CYCLE
  logic [ACC_COUNTERS-1:0][INC_W-1:0] inc;
  logic [   ALL_INC_W-1:0]            inc_all;
  logic [       INC_W-1:0]            load_inc;

  always_comb begin
    inc                 = '0;
    inc[ACC_LLR_RD]     = ones(acc.llr_rd);
    inc[ACC_EXTR_RD]    = ones(acc.extr_rd);
    inc[ACC_EXTR_WR]    = ones(acc.extr_wr);
    inc[ACC_METRIC_RD]  = ones(BANK_WRAPPERS'(acc.metric_rd));
    inc[ACC_METRIC_WR]  = ones(BANK_WRAPPERS'(acc.metric_wr));
    inc[ACC_DECIDED_RD] = ones(BANK_WRAPPERS'(acc.decided_rd));
    inc[ACC_DECIDED_WR] = ones(BANK_WRAPPERS'(acc.decided_wr));
    inc[ACC_BOUNDARY]   = ones({acc.boundary_wr, acc.boundary_rd});
    inc[ACC_HARD]       = ones(BANK_WRAPPERS'(acc.hard_wr));
  end

  always_comb begin
    inc_all = '0;
    for (int unsigned c = 0; c < ACC_COUNTERS; c++) begin
      inc_all = inc_all + ALL_INC_W'(inc[c]);
    end
  end

  assign load_inc = ones(acc.llr_wr);

  // LOAD
  // Each LLR set counts the writes of the job loading into it
  logic [LLR_SETS-1:0][ACC_W-1:0] set_writes_r;

  always_ff @(posedge i_clk) begin
    for (int unsigned s = 0; s < LLR_SETS; s++) begin
      if (load_start_r && load_set_r == 1'(s)) begin
        set_writes_r[s] <= '0;
      end else if (load_set_r == 1'(s) && load_inc != '0) begin
        set_writes_r[s] <= sat_add(set_writes_r[s], ACC_W'(load_inc));
      end
    end
  end

  // DECODE
  // Half-iterations h and h + 1 can both hold uncounted accesses, so they sit in two slots by
  // parity until the verdict of h moves its slot into the job's totals. The sweep that gives
  // the verdict runs alone and has its own count.
  logic [ACC_COUNTERS-1:0][       ACC_W-1:0]                   total_r;
  logic [PARITY_SLOTS-1:0][ACC_COUNTERS-1:0][HALF_COUNT_W-1:0] slot_r;
  logic [PARITY_SLOTS-1:0][HALF_COUNT_W-1:0]                   slot_all_r;
  logic [HALF_COUNT_W-1:0]                                     sweep_r;
  logic                                                        commit;
  logic                                                        commit_slot;
  logic                                                        fill_slot;

  assign commit      = verdict_valid_r;
  assign commit_slot = verdict_h_odd_r;
  assign fill_slot   = decode_h_odd_r;

  always_ff @(posedge i_clk) begin
    if (decode_take_r) begin
      total_r             <= '0;
      total_r[ACC_LLR_WR] <= set_writes_r[decode_set_r];
      slot_r              <= '0;
      slot_all_r          <= '0;
      sweep_r             <= '0;
    end else begin
      if (commit) begin
        for (int unsigned c = 0; c < ACC_COUNTERS; c++) begin
          total_r[c] <= sat_add(
              total_r[c],
              ACC_W'(slot_r[commit_slot][c]) + (c == int'(ACC_HARD) ? ACC_W'(sweep_r) : '0)
          );
        end
        slot_r[commit_slot]     <= '0;
        slot_all_r[commit_slot] <= '0;
        sweep_r                 <= '0;
      end

      if (inc_all != '0 && !(commit && commit_slot == fill_slot)) begin
        for (int unsigned c = 0; c < ACC_COUNTERS; c++) begin
          if (inc[c] != '0) begin
            slot_r[fill_slot][c] <= slot_r[fill_slot][c] + HALF_COUNT_W'(inc[c]);
          end
        end
        slot_all_r[fill_slot] <= slot_all_r[fill_slot] + HALF_COUNT_W'(inc_all);
      end

      if (acc.sweep_rd && !commit) begin
        sweep_r <= sweep_r + 1'b1;
      end
    end
  end

  // OUTPUT
  // The job leaves decode with its totals, and what is left in the slots was dropped
  logic [ACC_COUNTERS-1:0][ACC_W-1:0] output_r;

  always_ff @(posedge i_clk) begin
    if (output_take_r) begin
      output_r              <= total_r;
      output_r[ACC_DROPPED] <= ACC_W'(slot_all_r[0]) + ACC_W'(slot_all_r[1]);
    end else if (acc.out_rd) begin
      output_r[ACC_HARD] <= sat_add(output_r[ACC_HARD], ACC_W'(1'b1));
    end
  end

  // REPORT
  logic [ACC_COUNTERS-1:0][ACC_W-1:0] access_r;

  always_ff @(posedge i_clk) begin
    if (i_report_take) begin
      access_r <= i_report_counted ? output_r : '0;
    end
  end

  assign o_access = access_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [ACC_COUNTERS-1:0] slot_room;
  logic [  HALF_COUNT_W:0] slot_sum;

  always_comb begin
    for (int unsigned c = 0; c < ACC_COUNTERS; c++) begin
      slot_sum = (HALF_COUNT_W + 1)'(slot_r[fill_slot][c]) + (HALF_COUNT_W + 1)'(inc[c]);
      slot_room[c] = !slot_sum[HALF_COUNT_W];
    end
  end

  // Half-iteration h + 2 cannot start before the verdict of h frees a hard-decision buffer
  a_commit_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(commit && commit_slot == fill_slot && inc_all != '0));

  a_sweep_not_at_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(commit && acc.sweep_rd));

  a_slot_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_room == '1);

  a_take_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(decode_take_r && (inc_all != '0 || acc.sweep_rd || commit)));

  a_no_sweep_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !output_take_r || sweep_r == '0);

  a_output_take_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(output_take_r && (commit || acc.out_rd)));

  // The output reads of a job are over long before its report
  a_report_after_reads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_report_take && i_report_counted && (acc.out_rd || i_acc.out_rd || output_take_r)));
`endif

endmodule

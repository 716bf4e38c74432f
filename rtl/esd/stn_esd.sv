// Early state decision of one SISO engine, with its decided-state memory.
module stn_esd
  import stn_pkg::*;
#(
    localparam int unsigned RECORD_DEPTH = 2 * WIN_LEN,  // stage record, like the alpha array
    localparam int unsigned RECORD_ADDR_W = $clog2(RECORD_DEPTH)
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_flush,
    // PER HALF-ITERATION
    input  logic                            i_start,
    input  logic                            i_dec,
    input  logic        [        SEG_W-1:0] i_seg_len,
    input  logic        [ ESD_THRESH_W-1:0] i_thresh,
    input  logic                            i_decide,
    input  logic                            i_read,
    input  logic                            i_origin,
    // FORWARD STREAM
    input  logic                            i_fwd_valid,
    input  metric_vec_t                     i_fwd_alpha,
    output logic                            o_fwd_write,
    output metric_vec_t                     o_fwd_alpha,
    output logic                            o_fwd_decided,
    output logic                            o_fwd_accept,
    output logic        [      STATE_W-1:0] o_fwd_state,
    // STAGE RECORD
    input  logic        [RECORD_ADDR_W-1:0] i_bwd_addr,
    output logic                            o_bwd_decided,
    output logic        [      STATE_W-1:0] o_bwd_state,
    input  logic        [RECORD_ADDR_W-1:0] i_bit_addr,
    output logic                            o_bit_valid,
    output logic                            o_bit,
    // ACCESS STROBES
    output logic                            o_acc_decided_rd,
    output logic                            o_acc_decided_wr
);

  localparam int unsigned SLOTS = 4;  // words held ahead of and behind the stream
  localparam int unsigned SLOT_IDX_W = $clog2(SLOTS);
  localparam int unsigned ENTRY_W = $bits(dstate_t);
  localparam int unsigned ENTRY_IDX_W = $clog2(DSTATE_PER_WORD);  // stage within a word
  localparam int unsigned WORD_IDX_W = SEG_W - ENTRY_IDX_W;
  localparam int unsigned MET_SUM_W = MET_W + 1;
  localparam logic [MET_W-1:0] FLOOR = MET_W'(MET_FLOOR);
  localparam int unsigned LEAD_STAGES = 7;  // word i is read at stage 4i - 7

  typedef logic [STATES-1:0] state_set_t;

  // TRELLIS SETS
  function automatic logic [STATE_W-1:0] next_state(input logic [STATE_W-1:0] s, input logic u);
    return {u ^ s[1] ^ s[0], s[2:1]};
  endfunction

  function automatic state_set_t forward_one(input logic [STATE_W-1:0] s);
    state_set_t set;
    set = '0;
    set[next_state(s, 1'b0)] = 1'b1;
    set[next_state(s, 1'b1)] = 1'b1;
    return set;
  endfunction

  // Two steps fix only r3 of the target, equal to r1 of the source
  function automatic state_set_t forward_two(input logic r1);
    return r1 ? 8'b1010_1010 : 8'b0101_0101;
  endfunction

  function automatic state_set_t backward_one(input logic [1:0] r1_r2);
    state_set_t set;
    set = '0;
    set[{r1_r2, 1'b0}] = 1'b1;
    set[{r1_r2, 1'b1}] = 1'b1;
    return set;
  endfunction

  // Two steps back fix only r1 of the source, equal to r3 of the target
  function automatic state_set_t backward_two(input logic r3);
    return r3 ? 8'b1111_0000 : 8'b0000_1111;
  endfunction

  // HALF-ITERATION SETTINGS
  logic dec_r;
  logic [SEG_W-1:0] seg_len_r;
  logic [ESD_THRESH_W-1:0] thresh_r;
  logic decide_r;
  logic read_r;
  logic origin_r;  // stage 0 is the block's known start state

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_r     <= 1'b0;
      seg_len_r <= SEG_W'(K_MIN / LANES);
      thresh_r  <= '0;
      decide_r  <= 1'b0;
      read_r    <= 1'b0;
      origin_r  <= 1'b0;
    end else if (i_start) begin
      dec_r     <= i_dec;
      seg_len_r <= i_seg_len;
      thresh_r  <= i_thresh;
      decide_r  <= i_decide;
      read_r    <= i_read;
      origin_r  <= i_origin && i_decide;
    end
  end

  // STREAM POSITION
  logic running_r;
  logic [SEG_W-1:0] stage_r;
  logic [SEG_W-1:0] last_stage;
  logic [WORD_IDX_W-1:0] word_count;
  logic stream_last;

  assign last_stage  = seg_len_r - 1'b1;
  assign word_count  = WORD_IDX_W'((seg_len_r + SEG_W'(DSTATE_PER_WORD - 1)) >> ENTRY_IDX_W);
  assign stream_last = i_fwd_valid && (stage_r == last_stage);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      running_r <= 1'b0;
      stage_r   <= '0;
    end else if (i_start) begin
      running_r <= 1'b1;
      stage_r   <= '0;
    end else if (i_fwd_valid) begin
      running_r <= !stream_last;
      stage_r   <= stage_r + 1'b1;
    end
  end

  // READ-AHEAD
  // Words 0 and 1 are read right after the start. Word i >= 2 is read with
  // stage 4i - 7, at stages 1 mod 4, while the word writes fall at stages
  // 0 mod 4 or after the last stage.
  logic [1:0] early_rd_r;
  logic [WORD_IDX_W-1:0] ahead_word;
  logic stream_rd;
  logic ram_rd;
  logic [WORD_IDX_W-1:0] rd_word;
  logic capture_r;
  logic [SLOT_IDX_W-1:0] capture_slot_r;

  logic rd_due;
  logic rd_used;
  logic capture_used_r;

  assign ahead_word = WORD_IDX_W'((stage_r + SEG_W'(LEAD_STAGES)) >> ENTRY_IDX_W);
  assign stream_rd = i_fwd_valid && (stage_r[ENTRY_IDX_W-1:0] == ENTRY_IDX_W'(1)) &&
      (ahead_word < word_count);
  assign rd_due = i_rst_n && read_r && (early_rd_r[0] || early_rd_r[1] || stream_rd);
  assign rd_word = early_rd_r[0] ? '0 : early_rd_r[1] ? WORD_IDX_W'(1) : ahead_word;
  assign ram_rd = rd_due && rd_used;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      early_rd_r <= '0;
      capture_r  <= 1'b0;
    end else begin
      early_rd_r <= {early_rd_r[0], i_start && i_read};
      capture_r  <= rd_due;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_due) begin
      capture_slot_r <= rd_word[SLOT_IDX_W-1:0];
      capture_used_r <= rd_used;
    end
  end

  // WORD SLOTS
  // A word that holds no decision of this job is not read and fills its slot as undecided
  logic [DSTATE_WORD_W-1:0] ram_rdata;
  logic [SLOTS-1:0][DSTATE_WORD_W-1:0] slot_r;

  always_ff @(posedge i_clk) begin
    if (capture_r) begin
      slot_r[capture_slot_r] <= capture_used_r ? ram_rdata : '0;
    end
  end

  // Stage m of the segment as held in the slots, undecided outside 0..W-1
  // and in a half-iteration that reads nothing
  function automatic dstate_t old_entry(input logic [SEG_W+1:0] m, input logic [SEG_W-1:0] length,
                                        input logic valid_read,
                                        input logic [SLOTS-1:0][DSTATE_WORD_W-1:0] slots);
    dstate_t entry;
    entry = slots[m[ENTRY_IDX_W+:SLOT_IDX_W]][ENTRY_W*m[ENTRY_IDX_W-1:0]+:ENTRY_W];
    if (!valid_read || m[SEG_W+1] || (m[SEG_W:0] >= {1'b0, length})) begin
      entry = '0;
    end
    return entry;
  endfunction

  // OLD DECISIONS AROUND THE STAGE
  logic [SEG_W+1:0] stage_wide;
  dstate_t old_minus2;
  dstate_t old_minus1;
  dstate_t old_here;
  dstate_t old_plus1;
  dstate_t old_plus2;
  state_set_t possible_old;

  assign stage_wide = {2'b00, stage_r};
  assign old_minus2 = old_entry(stage_wide - (SEG_W + 2)'(2), seg_len_r, read_r, slot_r);
  assign old_minus1 = old_entry(stage_wide - (SEG_W + 2)'(1), seg_len_r, read_r, slot_r);
  assign old_here   = old_entry(stage_wide, seg_len_r, read_r, slot_r);
  assign old_plus1  = old_entry(stage_wide + (SEG_W + 2)'(1), seg_len_r, read_r, slot_r);
  assign old_plus2  = old_entry(stage_wide + (SEG_W + 2)'(2), seg_len_r, read_r, slot_r);

  // Engine 0 counts stage 0 as decided in state 0 for stages 1 and 2. The
  // term sits outside the acceptance loop, like the other old terms.
  logic origin_minus1;
  logic origin_minus2;

  assign origin_minus1 = origin_r && (stage_r == SEG_W'(1));
  assign origin_minus2 = origin_r && (stage_r == SEG_W'(2));

  always_comb begin
    possible_old = '1;
    if (old_minus2.decided) begin
      possible_old &= forward_two(old_minus2.state[2]);
    end
    if (old_minus1.decided) begin
      possible_old &= forward_one(old_minus1.state);
    end
    if (old_plus1.decided) begin
      possible_old &= backward_one(old_plus1.state[1:0]);
    end
    if (old_plus2.decided) begin
      possible_old &= backward_two(old_plus2.state[0]);
    end
    if (origin_minus2) begin
      possible_old &= forward_two(1'b0);
    end
    if (origin_minus1) begin
      possible_old &= forward_one('0);
    end
  end

  // CANDIDATE
  // Every normalized alpha has a zero and T >= 0, so a single state at or
  // above -T is the zero state, and it is the candidate.
  state_set_t above;
  logic candidate;
  logic [STATE_W-1:0] candidate_state;

  always_comb begin
    logic signed [MET_SUM_W-1:0] sum;
    candidate_state = '0;
    for (int s = 0; s < STATES; s++) begin
      sum = MET_SUM_W'($signed(i_fwd_alpha[s])) + MET_SUM_W'($signed({1'b0, thresh_r}));
      above[s] = !sum[MET_SUM_W-1];
      if (above[s]) begin
        candidate_state = STATE_W'(s);
      end
    end
  end

  assign candidate = (above != '0) && ((above & (above - 1'b1)) == '0);

  // ACCEPTANCE
  // The stages accepted one and two stages back in this pass restrict the
  // possible set of this one. This is the only loop of the unit.
  logic new1_valid_r;
  logic [STATE_W-1:0] new1_state_r;
  logic new2_valid_r;
  logic new2_r1_r;  // two steps on, only r1 of the state matters
  state_set_t possible;
  logic accept;
  logic decided;
  logic [STATE_W-1:0] decided_state;

  always_comb begin
    possible = possible_old;
    if (new1_valid_r) begin
      possible &= forward_one(new1_state_r);
    end
    if (new2_valid_r) begin
      possible &= forward_two(new2_r1_r);
    end
  end

  assign accept = i_fwd_valid && decide_r && (stage_r >= SEG_W'(2)) && !old_here.decided &&
      candidate && possible[candidate_state];
  assign decided = old_here.decided || accept;
  assign decided_state = old_here.decided ? old_here.state : accept ? candidate_state : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_start) begin
      new1_valid_r <= 1'b0;
      new2_valid_r <= 1'b0;
    end else if (i_fwd_valid) begin
      new1_valid_r <= accept;
      new2_valid_r <= new1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fwd_valid) begin
      new1_state_r <= candidate_state;
      new2_r1_r    <= new1_state_r[2];
    end
  end

  // STORED VECTOR
  always_comb begin
    for (int s = 0; s < STATES; s++) begin
      if (possible[s] || ($signed(i_fwd_alpha[s]) <= $signed(FLOOR))) begin
        o_fwd_alpha[s] = i_fwd_alpha[s];
      end else begin
        o_fwd_alpha[s] = FLOOR;
      end
    end
  end

  assign o_fwd_write   = i_fwd_valid && !decided;
  assign o_fwd_decided = i_fwd_valid && decided;
  assign o_fwd_accept  = accept;
  assign o_fwd_state   = decided_state;

  // DECIDED BIT
  logic prev_decided_r;
  logic [STATE_W-1:0] prev_state_r;
  logic bit_found;
  logic bit_value;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_start) begin
      prev_decided_r <= 1'b0;
    end else if (i_fwd_valid) begin
      prev_decided_r <= decided;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fwd_valid) begin
      prev_state_r <= decided_state;
    end
  end

  assign bit_found = i_fwd_valid && decided && prev_decided_r;
  assign bit_value = decided_state[2] ^ prev_state_r[1] ^ prev_state_r[0];

  // STAGE RECORD
  // Entry j is rewritten with stage j + 64 only after the backward unit
  // has read stage j, and the bit of stage j - 1 lands one cycle after its
  // entry, so the two writes of a cycle never meet.
  logic [RECORD_ADDR_W-1:0] record_addr;
  logic [RECORD_DEPTH-1:0] record_decided_r;
  logic [RECORD_DEPTH-1:0][STATE_W-1:0] record_state_r;
  logic [RECORD_DEPTH-1:0] record_bit_valid_r;
  logic [RECORD_DEPTH-1:0] record_bit_r;

  assign record_addr = stage_r[RECORD_ADDR_W-1:0];

  always_ff @(posedge i_clk) begin
    if (i_fwd_valid) begin
      record_decided_r[record_addr]   <= decided;
      record_state_r[record_addr]     <= decided_state;
      record_bit_valid_r[record_addr] <= 1'b0;
    end
    if (bit_found) begin
      record_bit_valid_r[record_addr-1'b1] <= 1'b1;
      record_bit_r[record_addr-1'b1]       <= bit_value;
    end
  end

  assign o_bwd_decided = record_decided_r[i_bwd_addr];
  assign o_bwd_state   = record_state_r[i_bwd_addr];
  assign o_bit_valid   = record_bit_valid_r[i_bit_addr];
  assign o_bit         = record_bit_r[i_bit_addr];

  // WORD ASSEMBLY
  // A word is written back only when it gained a decision in this pass. It
  // then holds every decision of its stages, because a word with an earlier
  // decision was read ahead.
  logic [DSTATE_WORD_W-1:0] word_acc_r;
  logic gained_r;
  logic [DSTATE_WORD_W-1:0] word_now;
  logic gained_now;
  logic word_end;
  logic word_write;
  logic wr_pending_r;
  logic [WORD_IDX_W-1:0] wr_word;
  logic [DSTATE_ADDR_W-1:0] wr_addr_r;
  logic [DSTATE_WORD_W-1:0] wr_data_r;

  assign wr_word = WORD_IDX_W'(stage_r >> ENTRY_IDX_W);

  always_comb begin
    word_now = (stage_r[ENTRY_IDX_W-1:0] == '0) ? '0 : word_acc_r;
    word_now[ENTRY_W*stage_r[ENTRY_IDX_W-1:0]+:ENTRY_W] = decided ? {1'b1, decided_state} : '0;
    gained_now = ((stage_r[1:0] != 2'd0) && gained_r) || accept;
  end

  assign word_end = i_fwd_valid &&
      ((stage_r[ENTRY_IDX_W-1:0] == ENTRY_IDX_W'(DSTATE_PER_WORD - 1)) || (stage_r == last_stage));
  assign word_write = word_end && decide_r && gained_now;

  always_ff @(posedge i_clk) begin
    if (i_fwd_valid) begin
      word_acc_r <= word_now;
      gained_r   <= gained_now;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      wr_pending_r <= 1'b0;
    end else begin
      wr_pending_r <= word_write;
    end
  end

  always_ff @(posedge i_clk) begin
    if (word_write) begin
      wr_addr_r <= dstate_addr(dec_r, wr_word);
      wr_data_r <= word_now;
    end
  end

  // USED FLAGS
  // One flag per word and decoder marks the words written in this job. A
  // decoder's flags are cleared when its first decision pass starts, so
  // words of an earlier job or from before reset are never read.
  logic [1:0][DSTATE_WORDS-1:0] used_r;

  assign rd_used = used_r[dec_r][rd_word];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r <= '0;
    end else if (i_start && i_decide && !i_read) begin
      used_r[i_dec] <= '0;
    end else if (word_write) begin
      used_r[dec_r][wr_word] <= 1'b1;
    end
  end

  function automatic logic [DSTATE_ADDR_W-1:0] dstate_addr(input logic dec,
                                                           input logic [WORD_IDX_W-1:0] word);
    return dec ? DSTATE_ADDR_W'(DSTATE_WORDS) + DSTATE_ADDR_W'(word) : DSTATE_ADDR_W'(word);
  endfunction

  // DECIDED-STATE MEMORY
  logic ram_wr;
  logic [DSTATE_ADDR_W-1:0] ram_addr;

  assign ram_wr   = i_rst_n && wr_pending_r;
  assign ram_addr = ram_wr ? wr_addr_r : dstate_addr(dec_r, rd_word);

  stn_ram_1p #(
      .DEPTH(2 * DSTATE_WORDS),
      .WIDTH(DSTATE_WORD_W)
  ) u_dstate_ram (
      .i_clk  (i_clk),
      .i_rd   (ram_rd),
      .i_wr   (ram_wr),
      .i_addr (ram_addr),
      .i_wdata(wr_data_r),
      .i_wmask({DSTATE_WORD_W{1'b1}}),
      .o_rdata(ram_rdata)
  );

  assign o_acc_decided_rd = ram_rd;
  assign o_acc_decided_wr = ram_wr;

  // ASSERTIONS
  // Each property is one Boolean expression, so the formal flow reads the
  // same assertions as the simulator.
`ifndef SYNTHESIS
  logic prev2_decided_r;
  logic prev2_r1_r;
  logic reach_one;
  logic reach_two;
  logic bit_next_ok;
  logic accepted_alpha_ok;
  logic alpha_has_zero;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_start) begin
      prev2_decided_r <= 1'b0;
    end else if (i_fwd_valid) begin
      prev2_decided_r <= prev_decided_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fwd_valid) begin
      prev2_r1_r <= prev_state_r[2];
    end
  end

  assign reach_one   = forward_one(prev_state_r) [decided_state];
  assign reach_two   = forward_two(prev2_r1_r) [decided_state];
  assign bit_next_ok = (next_state(prev_state_r, bit_value) == decided_state);

  always_comb begin
    accepted_alpha_ok = (i_fwd_alpha[candidate_state] == '0);
    alpha_has_zero = 1'b0;
    for (int s = 0; s < STATES; s++) begin
      if (s != int'(candidate_state) && int'($signed(i_fwd_alpha[s])) >= -int'(thresh_r)) begin
        accepted_alpha_ok = 1'b0;
      end
      alpha_has_zero = alpha_has_zero || (i_fwd_alpha[s] == '0);
    end
  end

  a_ram_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ram_rd && ram_wr));

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_start || (!running_r && !wr_pending_r && !early_rd_r[0]));

  a_read_used_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !ram_rd || used_r[dec_r][rd_word]);

  a_read_needs_decide :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_start && i_read) || i_decide);

  a_seg_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_start || ((i_seg_len >= SEG_W'(K_MIN / LANES)) && (i_seg_len <= SEG_W'(SEG_MAX))));

  a_fwd_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_fwd_valid || (running_r && !i_start));

  a_fwd_consecutive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      !(running_r && stage_r != '0) || i_fwd_valid);

  // The first stage may not come before words 0 and 1 are on their way
  a_fwd_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_fwd_valid || (early_rd_r == '0));

  a_alpha_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_fwd_valid || alpha_has_zero);

  a_no_decision_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !accept || (decide_r && (stage_r >= SEG_W'(2))));

  a_decided_not_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_fwd_decided && o_fwd_write));

  a_reachable_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_fwd_valid && decided && prev_decided_r) || reach_one);

  a_reachable_two :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_fwd_valid && decided && prev2_decided_r) || reach_two);

  a_reachable_origin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_fwd_valid && decided && origin_minus2) || !decided_state[0]);

  a_bit_agrees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !bit_found || bit_next_ok);

  a_accepted_alpha :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !accept || accepted_alpha_ok);
`endif

endmodule

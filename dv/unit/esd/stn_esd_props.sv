// Reachability and persistence of decided states, seen at the ports of stn_esd.
module stn_esd_props
  import stn_pkg::*;
#(
    parameter  int unsigned SEG_CAP       = SEG_MAX,  // largest W the shadow holds
    parameter  bit          CHECK_DECIDE  = 1'b1,  // decisions, reachability, memory strobes
    parameter  bit          CHECK_VECTOR  = 1'b1,  // vector written to the alpha array
    parameter  bit          CHECK_RECORD  = 1'b1,  // stage record and decided bits
    localparam int unsigned RECORD_DEPTH  = 2 * WIN_LEN,
    localparam int unsigned RECORD_ADDR_W = $clog2(RECORD_DEPTH),
    localparam int unsigned PASS_W        = 4
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_flush,
    input logic                     i_start,
    input logic                     i_dec,
    input logic [        SEG_W-1:0] i_seg_len,
    input logic [ ESD_THRESH_W-1:0] i_thresh,
    input logic                     i_decide,
    input logic                     i_read,
    input logic                     i_origin,
    input logic                     i_fwd_valid,
    input metric_vec_t              i_fwd_alpha,
    input logic                     o_fwd_write,
    input metric_vec_t              o_fwd_alpha,
    input logic                     o_fwd_decided,
    input logic                     o_fwd_accept,
    input logic [      STATE_W-1:0] o_fwd_state,
    input logic [RECORD_ADDR_W-1:0] i_bwd_addr,
    input logic                     o_bwd_decided,
    input logic [      STATE_W-1:0] o_bwd_state,
    input logic [RECORD_ADDR_W-1:0] i_bit_addr,
    input logic                     o_bit_valid,
    input logic                     o_bit,
    input logic                     o_acc_decided_rd,
    input logic                     o_acc_decided_wr
);

  localparam int unsigned WORDS_CAP = (SEG_CAP + DSTATE_PER_WORD - 1) / DSTATE_PER_WORD;
  localparam int unsigned WORD_IDX_W = $clog2(WORDS_CAP + 1);
  localparam logic signed [MET_W-1:0] FLOOR = MET_W'(MET_FLOOR);

  // TRELLIS SETS
  function automatic logic [STATES-1:0] forward_one(input logic [STATE_W-1:0] state);
    logic [STATES-1:0] set;
    set = '0;
    set[{1'b0, state[2:1]}] = 1'b1;
    set[{1'b1, state[2:1]}] = 1'b1;
    return set;
  endfunction

  function automatic logic [STATES-1:0] forward_two(input logic [STATE_W-1:0] state);
    logic [STATES-1:0] set;
    set = '0;
    for (int s = 0; s < STATES; s++) begin
      set[s] = s[0] == state[2];
    end
    return set;
  endfunction

  function automatic logic [STATES-1:0] backward_one(input logic [STATE_W-1:0] state);
    logic [STATES-1:0] set;
    set = '0;
    for (int s = 0; s < STATES; s++) begin
      set[s] = s[2:1] == state[1:0];
    end
    return set;
  endfunction

  function automatic logic [STATES-1:0] backward_two(input logic [STATE_W-1:0] state);
    logic [STATES-1:0] set;
    set = '0;
    for (int s = 0; s < STATES; s++) begin
      set[s] = s[2] == state[0];
    end
    return set;
  endfunction

  function automatic logic branch_bit(input logic [STATE_W-1:0] state,
                                      input logic [STATE_W-1:0] next_state);
    return next_state[2] ^ state[1] ^ state[0];
  endfunction

  // PASS STATE
  logic                         dec_r;
  logic [            SEG_W-1:0] seg_len_r;
  logic [     ESD_THRESH_W-1:0] thresh_r;
  logic                         decide_r;
  logic                         read_r;
  logic                         origin_r;  // stage 0 counts as decided in state 0
  logic                         streaming_r;  // stages of the pass still to come
  logic                         pass_valid_r;  // the pass started after the last reset or flush
  logic                         pass_whole_r;  // every stage of the pass was seen
  logic [            SEG_W-1:0] stage_r;
  logic [           PASS_W-1:0] pass_r;
  logic                         last1_decided_r;
  logic [          STATE_W-1:0] last1_state_r;
  logic                         last2_decided_r;
  logic [          STATE_W-1:0] last2_state_r;
  logic [       WORD_IDX_W-1:0] reads_r;
  logic [       WORD_IDX_W-1:0] writes_r;
  logic [        WORDS_CAP-1:0] gained_r;
  logic [       WORD_IDX_W-1:0] reads_expected_r;

  // decisions of the job per decoder, as the unit announced them
  logic [                  1:0] shadow_valid_r;
  logic [            SEG_W-1:0] shadow_len_r         [2];
  logic [          SEG_CAP-1:0] shadow_decided_r     [2];
  logic [        WORDS_CAP-1:0] shadow_word_used_r   [2];  // word holds a decision
  logic [          STATE_W-1:0] shadow_state_r       [2][SEG_CAP];

  // copy of the stage record
  logic [     RECORD_DEPTH-1:0] record_valid_r;
  logic [     RECORD_DEPTH-1:0] record_decided_r;
  logic [          STATE_W-1:0] record_state_r       [RECORD_DEPTH];
  logic [     RECORD_DEPTH-1:0] record_bit_known_r;
  logic [     RECORD_DEPTH-1:0] record_next_decided_r;
  logic [          STATE_W-1:0] record_next_state_r  [RECORD_DEPTH];

  // CURRENT STAGE
  logic                         stage_valid;
  logic [            SEG_W-1:0] ahead1_index;
  logic [            SEG_W-1:0] ahead2_index;
  logic [            SEG_W-1:0] stage;
  logic                         ahead1_decided;
  logic [          STATE_W-1:0] ahead1_state;
  logic                         ahead2_decided;
  logic [          STATE_W-1:0] ahead2_state;
  logic                         old_decided;
  logic [          STATE_W-1:0] old_state;
  logic [          STATES-1:0] possible;
  logic [          STATES-1:0] marked;
  logic                         candidate;
  logic [          STATE_W-1:0] candidate_state;
  metric_vec_t                  masked_alpha;
  logic [      RECORD_ADDR_W-1:0] record_addr;
  logic [      RECORD_ADDR_W-1:0] previous_addr;
  logic                         last_stage;
  logic [       WORD_IDX_W-1:0] gained_words;
  logic [       WORD_IDX_W-1:0] used_words;
  logic signed [MET_W:0] thresh_negative;

  assign stage_valid = i_fwd_valid && streaming_r && pass_valid_r;
  assign stage = stage_r;
  assign record_addr = stage_r[RECORD_ADDR_W-1:0];
  assign previous_addr = record_addr - 1'b1;
  assign last_stage = stage_r == seg_len_r - 1'b1;
  assign thresh_negative = -$signed({{(MET_W + 1 - ESD_THRESH_W) {1'b0}}, thresh_r});

  assign ahead1_index = stage_r + SEG_W'(1);
  assign ahead2_index = stage_r + SEG_W'(2);

  always_comb begin
    ahead1_decided = 1'b0;
    ahead1_state = '0;
    ahead2_decided = 1'b0;
    ahead2_state = '0;
    old_decided = 1'b0;
    old_state = '0;
    if (read_r && shadow_valid_r[dec_r]) begin
      if (stage_r < SEG_W'(SEG_CAP)) begin
        old_decided = shadow_decided_r[dec_r][stage_r];
        old_state = shadow_state_r[dec_r][stage_r];
      end
      if (ahead1_index < seg_len_r && ahead1_index < SEG_W'(SEG_CAP)) begin
        ahead1_decided = shadow_decided_r[dec_r][ahead1_index];
        ahead1_state = shadow_state_r[dec_r][ahead1_index];
      end
      if (ahead2_index < seg_len_r && ahead2_index < SEG_W'(SEG_CAP)) begin
        ahead2_decided = shadow_decided_r[dec_r][ahead2_index];
        ahead2_state = shadow_state_r[dec_r][ahead2_index];
      end
    end
  end

  // P_j from this pass's view of j - 1 and j - 2 and the earlier decisions ahead
  always_comb begin
    possible = '1;
    if (decide_r) begin
      if (last1_decided_r) possible &= forward_one(last1_state_r);
      if (last2_decided_r) possible &= forward_two(last2_state_r);
      if (ahead1_decided) possible &= backward_one(ahead1_state);
      if (ahead2_decided) possible &= backward_two(ahead2_state);
    end
  end

  // Exactly one state at or above -T, which is then the zero of the vector
  always_comb begin
    logic [STATE_W:0] marked_count;
    marked = '0;
    marked_count = '0;
    candidate_state = '0;
    for (int s = 0; s < STATES; s++) begin
      marked[s] = $signed({i_fwd_alpha[s][MET_W-1], i_fwd_alpha[s]}) >= thresh_negative;
      if (marked[s]) begin
        candidate_state = STATE_W'(s);
        marked_count = marked_count + 1'b1;
      end
    end
    candidate = marked_count == 1 && i_fwd_alpha[candidate_state] == '0;
  end

  always_comb begin
    for (int s = 0; s < STATES; s++) begin
      if (possible[s] || $signed(i_fwd_alpha[s]) <= FLOOR) begin
        masked_alpha[s] = i_fwd_alpha[s];
      end else begin
        masked_alpha[s] = FLOOR;
      end
    end
  end

  // words that gained a decision in the pass, and words of the decoder that
  // hold one, which a reading pass must read
  always_comb begin
    gained_words = '0;
    used_words = '0;
    for (int i = 0; i < WORDS_CAP; i++) begin
      if (gained_r[i]) gained_words = gained_words + 1'b1;
      if (shadow_word_used_r[i_dec][i]) used_words = used_words + 1'b1;
    end
  end

  // TRACKING
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      streaming_r <= 1'b0;
      pass_valid_r <= 1'b0;
      pass_whole_r <= 1'b0;
      shadow_valid_r <= '0;
      record_valid_r <= '0;
      record_bit_known_r <= '0;
    end else if (i_start) begin
      dec_r <= i_dec;
      seg_len_r <= i_seg_len;
      thresh_r <= i_thresh;
      decide_r <= i_decide;
      read_r <= i_read;
      origin_r <= i_origin;
      streaming_r <= 1'b1;
      pass_valid_r <= 1'b1;
      pass_whole_r <= 1'b0;
      stage_r <= '0;
      pass_r <= pass_r + 1'b1;
      last1_decided_r <= 1'b0;
      last2_decided_r <= 1'b0;
      reads_r <= '0;
      writes_r <= '0;
      gained_r <= '0;
      reads_expected_r <= i_read ? used_words : '0;

      // the first pass with decisions starts the decoder's record of the job
      if (i_decide && !i_read) begin
        shadow_valid_r[i_dec] <= 1'b1;
        shadow_len_r[i_dec] <= i_seg_len;
        shadow_decided_r[i_dec] <= '0;
        shadow_word_used_r[i_dec] <= '0;
      end
    end else begin
      if (o_acc_decided_rd) reads_r <= reads_r + 1'b1;
      if (o_acc_decided_wr) writes_r <= writes_r + 1'b1;
      if (stage_valid) begin
        stage_r <= stage_r + 1'b1;
        if (last_stage) begin
          streaming_r <= 1'b0;
          pass_whole_r <= 1'b1;
        end
        // the known start state stands in for stage 0 of engine 0
        if (origin_r && decide_r && stage_r == '0) begin
          last1_decided_r <= 1'b1;
          last1_state_r <= '0;
        end else begin
          last1_decided_r <= o_fwd_decided;
          last1_state_r <= o_fwd_state;
        end
        last2_decided_r <= last1_decided_r;
        last2_state_r <= last1_state_r;
        if (o_fwd_accept) begin
          shadow_decided_r[dec_r][stage_r] <= 1'b1;
          shadow_state_r[dec_r][stage_r] <= o_fwd_state;
          gained_r[stage_r[SEG_W-1:2]] <= 1'b1;
          shadow_word_used_r[dec_r][stage_r[SEG_W-1:2]] <= 1'b1;
        end

        record_valid_r[record_addr] <= 1'b1;
        record_decided_r[record_addr] <= o_fwd_decided;
        record_state_r[record_addr] <= o_fwd_state;
        record_bit_known_r[record_addr] <= last_stage;
        record_next_decided_r[record_addr] <= 1'b0;
        if (stage_r != '0) begin
          record_bit_known_r[previous_addr] <= 1'b1;
          record_next_decided_r[previous_addr] <= o_fwd_decided;
          record_next_state_r[previous_addr] <= o_fwd_state;
        end
      end
    end
  end

  // PROPERTIES
  logic rule_accept;
  logic rule_reach_back;
  logic rule_reach_ahead;
  logic rule_persist;
  logic rule_no_phantom;
  logic rule_off;
  logic rule_write;
  logic rule_vector;
  logic rule_state;
  logic rule_record;
  logic rule_bit;
  logic rule_memory;
  logic rule_counts;
  logic rule_read_order;
  logic rule_start;

  // An accepted stage is a candidate in P_j, at j >= 2, not decided before
  assign rule_accept = !o_fwd_accept || (stage_valid && decide_r && stage >= SEG_W'(2) &&
                       !old_decided && o_fwd_decided && candidate &&
                       candidate_state == o_fwd_state && possible[o_fwd_state]);

  // Every decided stage is reachable from the decided stages one and two before it
  assign rule_reach_back = !(stage_valid && o_fwd_decided) ||
      ((!last1_decided_r || forward_one(last1_state_r)[o_fwd_state]) &&
       (!last2_decided_r || forward_two(last2_state_r)[o_fwd_state]));

  // and reaches the stages one and two after it that were decided earlier
  assign rule_reach_ahead = !(stage_valid && o_fwd_decided) ||
      ((!ahead1_decided || backward_one(ahead1_state)[o_fwd_state]) &&
       (!ahead2_decided || backward_two(ahead2_state)[o_fwd_state]));

  // An earlier decision stays, with its state
  assign rule_persist = !(stage_valid && old_decided) ||
      (o_fwd_decided && !o_fwd_accept && o_fwd_state == old_state);

  // Nothing is decided that the job did not decide, whatever the memory held
  assign rule_no_phantom = !(stage_valid && o_fwd_decided && !o_fwd_accept) || old_decided;

  assign rule_off = !(stage_valid && !decide_r) || (!o_fwd_decided && !o_fwd_accept);

  assign rule_write = stage_valid ? (o_fwd_write == !o_fwd_decided) :
      (!o_fwd_write && !o_fwd_accept);

  assign rule_vector = !(stage_valid && o_fwd_write) || o_fwd_alpha == masked_alpha;

  assign rule_state = !(stage_valid && !o_fwd_decided) || o_fwd_state == '0;

  // The stage record reads back what the forward side announced
  assign rule_record = !record_valid_r[i_bwd_addr] ||
      (o_bwd_decided == record_decided_r[i_bwd_addr] &&
       (!o_bwd_decided || o_bwd_state == record_state_r[i_bwd_addr]));

  // A decided bit comes from two decided neighbours and agrees with their branch
  assign rule_bit = !(record_valid_r[i_bit_addr] && record_bit_known_r[i_bit_addr]) ||
      (o_bit_valid == (record_decided_r[i_bit_addr] && record_next_decided_r[i_bit_addr]) &&
       (!o_bit_valid ||
        (forward_one(record_state_r[i_bit_addr])[record_next_state_r[i_bit_addr]] &&
         o_bit == branch_bit(record_state_r[i_bit_addr], record_next_state_r[i_bit_addr]))));

  // One access a cycle, reads only in a reading pass, writes only with decisions
  assign rule_memory = !(o_acc_decided_rd && o_acc_decided_wr) &&
      (!o_acc_decided_rd || (pass_valid_r && read_r)) &&
      (!o_acc_decided_wr || (pass_valid_r && decide_r));

  // A whole pass reads the words that held a decision at its start and
  // writes the ones that gained a decision
  assign rule_counts = !(i_start && pass_valid_r && pass_whole_r) ||
      (reads_r == reads_expected_r && writes_r == (decide_r ? gained_words : '0));

  // ENVIRONMENT RULES
  // i_read only with i_decide, after the decoder's first decision pass of the
  // job and with the same W, and no start while a stream is running
  assign rule_read_order = !(i_start && i_read) ||
      (i_decide && shadow_valid_r[i_dec] && i_seg_len == shadow_len_r[i_dec]);
  assign rule_start = !(i_start && (streaming_r || i_fwd_valid)) && !(i_fwd_valid && !streaming_r);

  // ASSERTIONS
  if (CHECK_DECIDE) begin : g_decide
    a_accept: assert property (@(posedge i_clk) !i_rst_n || rule_accept);
    a_reach_back: assert property (@(posedge i_clk) !i_rst_n || rule_reach_back);
    a_reach_ahead: assert property (@(posedge i_clk) !i_rst_n || rule_reach_ahead);
    a_persist: assert property (@(posedge i_clk) !i_rst_n || rule_persist);
    a_no_phantom: assert property (@(posedge i_clk) !i_rst_n || rule_no_phantom);
    a_off: assert property (@(posedge i_clk) !i_rst_n || rule_off);
    a_write: assert property (@(posedge i_clk) !i_rst_n || rule_write);
    a_state: assert property (@(posedge i_clk) !i_rst_n || rule_state);
    a_memory: assert property (@(posedge i_clk) rule_memory && (i_rst_n ||
                                                    (!o_acc_decided_rd && !o_acc_decided_wr)));
    a_counts: assert property (@(posedge i_clk) !i_rst_n || rule_counts);
  end

  if (CHECK_VECTOR) begin : g_vector
    a_vector: assert property (@(posedge i_clk) !i_rst_n || rule_vector);
  end

  if (CHECK_RECORD) begin : g_record
    a_record: assert property (@(posedge i_clk) !i_rst_n || rule_record);
    a_bit: assert property (@(posedge i_clk) !i_rst_n || rule_bit);
  end

  a_read_order: assert property (@(posedge i_clk) !i_rst_n || rule_read_order);
  a_start: assert property (@(posedge i_clk) !i_rst_n || i_flush || rule_start);

endmodule

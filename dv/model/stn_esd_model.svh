// EARLY STATE DECISION
// States are 0 to 7, and -1 stands for an undecided stage.

// One accepted decision, kept for diagnosis when asked for
class stn_esd_event;
  int stage;
  int state;
  int margin;  // largest alpha among the other seven states
  bit [7:0] possible;
  int neighbour[4];  // decided states of k - 2, k - 1, k + 1, k + 2 that formed P_k
  bit this_pass[2];  // k - 2 and k - 1 were accepted in this half-iteration
  int apriori;  // a-priori value read at the stage
  bit flagged;  // the word read was flagged
  bit hard_read;  // hard bit read with the a-priori
endclass

class stn_esd_model;
  // F_steps(state), the states reachable in exactly that many steps
  static function bit [7:0] forward_set(int state, int steps);
    bit [7:0] set;
    bit [7:0] next_set;
    set = 8'(1 << state);
    for (int step = 0; step < steps; step++) begin
      next_set = '0;
      for (int s = 0; s < 8; s++) begin
        if (set[s]) begin
          next_set[s >> 1] = 1'b1;
          next_set[4 + (s >> 1)] = 1'b1;
        end
      end
      set = next_set;
    end
    return set;
  endfunction

  // B_steps(state), the states that reach it in exactly that many steps
  static function bit [7:0] backward_set(int state, int steps);
    bit [7:0] set;
    bit [7:0] next_set;
    set = 8'(1 << state);
    for (int step = 0; step < steps; step++) begin
      next_set = '0;
      for (int s = 0; s < 8; s++) begin
        if (set[s]) begin
          next_set[2 * (s & 3)] = 1'b1;
          next_set[2 * (s & 3) + 1] = 1'b1;
        end
      end
      set = next_set;
    end
    return set;
  endfunction

  // P_k from the decided states of k - 2, k - 1, k + 1 and k + 2
  static function bit [7:0] possible(int dec_m2, int dec_m1, int dec_p1, int dec_p2);
    bit [7:0] set;
    set = 8'hFF;
    if (dec_m2 >= 0) set &= forward_set(dec_m2, 2);
    if (dec_m1 >= 0) set &= forward_set(dec_m1, 1);
    if (dec_p1 >= 0) set &= backward_set(dec_p1, 1);
    if (dec_p2 >= 0) set &= backward_set(dec_p2, 2);
    return set;
  endfunction

  // The single state at zero when all others are below -T, else -1
  static function int candidate(input int alpha[8], int thresh);
    int c;
    int value;
    c = -1;
    for (int s = 0; s < 8; s++) begin
      value = ((alpha[s] & 1023) ^ 512) - 512;
      if (value == 0) begin
        if (c >= 0) return -1;
        c = s;
      end else if (value >= -thresh) begin
        return -1;
      end
    end
    return c;
  endfunction

  // Input u_k between decided states D_k and D_{k+1}
  static function bit decided_bit(int state_k, int state_k1);
    return 1'(((state_k1 >> 2) ^ (state_k >> 1) ^ state_k) & 1);
  endfunction

  // D_k to D_{k+1} is one trellis branch
  static function bit connected(int state_k, int state_k1);
    return forward_set(state_k, 1)[state_k1];
  endfunction

  // Forward metrics the backward unit uses at a stage, 10-bit as stored
  static function void stored_vector(input int alpha[8], int decided, bit [7:0] possible_set, output int v[8]);
    int value;
    for (int s = 0; s < 8; s++) begin
      value = ((alpha[s] & 1023) ^ 512) - 512;
      if (decided >= 0) value = (s == decided) ? 0 : MET_FLOOR;
      else if (!possible_set[s] && value > MET_FLOOR) value = MET_FLOOR;
      v[s] = value & 1023;
    end
  endfunction

  // Decided-state word of four stages, local stage j in bits 4(j mod 4) + 3 down to 4(j mod 4).
  // An undecided stage is written with its state bits zero.
  static function bit [15:0] pack_word(input int states[4]);
    bit [15:0] word;
    word = '0;
    for (int i = 0; i < 4; i++) begin
      if (states[i] >= 0) word[4 * i +: 4] = {1'b1, 3'(states[i])};
    end
    return word;
  endfunction

  static function void unpack_word(bit [15:0] word, output int states[4]);
    for (int i = 0; i < 4; i++) states[i] = word[4 * i + 3] ? int'(word[4 * i +: 3]) : -1;
  endfunction
endclass

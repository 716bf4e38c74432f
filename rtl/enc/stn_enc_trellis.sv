// Both constituent encoders with termination, writing the three coded streams.
module stn_enc_trellis
  import stn_pkg::*;
  import stn_enc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic             i_start,
    input  logic [  K_W-1:0] i_k,
    input  logic [  K_W-1:0] i_f,
    input  logic [POS_W-1:0] i_kpi,
    input  logic [COL_W-1:0] i_dummies,
    output logic             o_done,

    // ONE-LANE QPP
    output logic           o_qpp_start,
    output logic           o_qpp_step,
    input  logic [K_W-1:0] i_qpp_pi,

    // INFORMATION-BIT BUFFER READ PORT
    output logic                   o_info_rd,
    output logic [INFO_ADDR_W-1:0] o_info_addr,
    input  logic [INFO_WORD_W-1:0] i_info_rdata,

    // SYSTEMATIC AND PARITY-1 BUFFER WRITE PORT
    output logic                    o_sp_wr,
    output logic [CODED_ADDR_W-1:0] o_sp_addr,
    output logic [2*CHUNK_ROWS-1:0] o_sp_wdata,
    output logic [2*CHUNK_ROWS-1:0] o_sp_wmask,

    // PARITY-2 BUFFER WRITE PORT
    output logic                    o_p2_wr,
    output logic [CODED_ADDR_W-1:0] o_p2_addr,
    output logic [  CHUNK_ROWS-1:0] o_p2_wdata,
    output logic [  CHUNK_ROWS-1:0] o_p2_wmask
);

  localparam int unsigned TAIL_STEPS = 4;

  typedef enum logic [1:0] {
    TRELLIS_IDLE,
    TRELLIS_RUN,
    TRELLIS_TAIL,
    TRELLIS_DONE
  } trellis_state_e;

  trellis_state_e state_r;
  trellis_state_e state_nxt;

  // NATURAL ORDER (ENCODER 1)
  logic [K_W-1:0] count1_r;  // bits encoded
  logic [INFO_ADDR_W:0] nat_word_r;  // next word to fetch
  logic [INFO_ADDR_W:0] nat_last;
  logic nat_pending_r;
  logic [INFO_WORD_W-1:0] next_word_r;
  logic next_valid_r;
  logic [INFO_WORD_W-1:0] cur_word_r;
  logic [INFO_BIT_W:0] cur_left_r;
  logic nat_read;
  logic step1;
  logic bit1;
  logic [STATE_W-1:0] state1_r;
  logic [STATE_W:0] next1;
  logic [POS_W-1:0] pos1_r;

  // INTERLEAVED ORDER (ENCODER 2)
  logic qpp_valid_r;
  logic [K_W-1:0] issued2_r;
  logic pi_read;
  logic pi_read_r;
  logic [K_W-1:0] pi_r;
  logic [K_W-1:0] count2_r;
  logic bit2;
  logic [STATE_W-1:0] state2_r;
  logic [STATE_W:0] next2;
  logic [POS_W-1:0] pos2_r;  // parity-2 sits one position down, see below
  logic [POS_W-1:0] pos2_start;
  logic [POS_W-1:0] kpi_last;

  // TAILS
  logic [$clog2(TAIL_STEPS)-1:0] tail_index_r;
  logic [5:0] tail1;
  logic [5:0] tail2;
  logic [TAIL_STEPS-1:0][2:0] tail_bits;  // d0, d1, d2 of K + index
  logic [POS_W-1:0] tail_pos;
  logic [POS_W-1:0] tail_pos2;

  // CONTROL
  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      TRELLIS_IDLE: begin
        if (i_start) begin
          state_nxt = TRELLIS_RUN;
        end
      end
      TRELLIS_RUN: begin
        if (count1_r == i_k && count2_r == i_k) begin
          state_nxt = TRELLIS_TAIL;
        end
      end
      TRELLIS_TAIL: begin
        if (tail_index_r == 2'(TAIL_STEPS - 1)) begin
          state_nxt = TRELLIS_DONE;
        end
      end
      TRELLIS_DONE: state_nxt = TRELLIS_IDLE;
      default: state_nxt = TRELLIS_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= TRELLIS_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  assign o_done = (state_r == TRELLIS_DONE);

  // BUFFER PORT
  // Encoder 1 takes a whole word every 64 bits, so its fetch wins the port and the
  // interleaved reads pause for that cycle.
  assign nat_last = (INFO_ADDR_W + 1)'((i_k - 1'b1) >> INFO_BIT_W);
  assign nat_read = (state_r == TRELLIS_RUN) && !next_valid_r && !nat_pending_r &&
      (nat_word_r <= nat_last);
  assign pi_read = (state_r == TRELLIS_RUN) && !nat_read && qpp_valid_r && (issued2_r != i_k);

  assign o_info_rd = nat_read || pi_read;
  assign o_info_addr = nat_read ? nat_word_r[INFO_ADDR_W-1:0] :
      INFO_ADDR_W'(i_qpp_pi >> INFO_BIT_W);

  assign o_qpp_start = i_start;
  assign o_qpp_step = pi_read;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qpp_valid_r   <= 1'b0;
      nat_pending_r <= 1'b0;
      pi_read_r     <= 1'b0;
    end else begin
      qpp_valid_r   <= i_start || (qpp_valid_r && state_r != TRELLIS_DONE);
      nat_pending_r <= nat_read;
      pi_read_r     <= pi_read;
    end
  end

  // ENCODER 1
  assign step1 = (state_r == TRELLIS_RUN) && (cur_left_r != '0) && (count1_r != i_k);
  assign bit1  = cur_word_r[0] && (count1_r >= i_f);
  assign next1 = rsc_step(state1_r, bit1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      nat_word_r   <= '0;
      next_valid_r <= 1'b0;
      cur_left_r   <= '0;
      count1_r     <= '0;
      state1_r     <= '0;
      pos1_r       <= POS_W'(i_dummies);
    end else begin
      if (nat_read) begin
        nat_word_r <= nat_word_r + 1'b1;
      end
      if (step1) begin
        count1_r <= count1_r + 1'b1;
        state1_r <= next1[STATE_W:1];
        pos1_r   <= pos1_r + 1'b1;
      end

      // The word is refilled in the cycle the last bit is used, so one bit flows every cycle
      if ((cur_left_r == '0 || (step1 && cur_left_r == (INFO_BIT_W + 1)'(1))) && next_valid_r) begin
        cur_word_r   <= next_word_r;
        cur_left_r   <= (INFO_BIT_W + 1)'(INFO_WORD_W);
        next_valid_r <= 1'b0;
      end else begin
        if (step1) begin
          cur_word_r <= cur_word_r >> 1;
          cur_left_r <= cur_left_r - 1'b1;
        end
        if (nat_pending_r) begin
          next_word_r  <= i_info_rdata;
          next_valid_r <= 1'b1;
        end
      end
    end
  end

  // ENCODER 2
  // Parity-2 is stored at position i - 1 (mod KPI), so a column of its buffer reads out the
  // stream that the sub-block interleaver shifts by one.
  assign kpi_last = i_kpi - 1'b1;
  assign pos2_start = (i_dummies == '0) ? kpi_last : POS_W'(i_dummies) - 1'b1;
  assign bit2 = i_info_rdata[pi_r[INFO_BIT_W-1:0]] && (pi_r >= i_f);
  assign next2 = rsc_step(state2_r, bit2);

  always_ff @(posedge i_clk) begin
    if (pi_read) begin
      pi_r <= i_qpp_pi;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      issued2_r <= '0;
      count2_r  <= '0;
      state2_r  <= '0;
      pos2_r    <= pos2_start;
    end else begin
      if (pi_read) begin
        issued2_r <= issued2_r + 1'b1;
      end
      if (pi_read_r) begin
        count2_r <= count2_r + 1'b1;
        state2_r <= next2[STATE_W:1];
        pos2_r   <= (pos2_r == kpi_last) ? '0 : pos2_r + 1'b1;
      end
    end
  end

  // TAILS
  // Positions K to K + 3 are the last four of the sub-block, KPI - 4 to KPI - 1
  assign tail1 = rsc_tail(state1_r);
  assign tail2 = rsc_tail(state2_r);
  assign tail_bits[0] = {tail1[2], tail1[1], tail1[0]};
  assign tail_bits[1] = {tail1[5], tail1[4], tail1[3]};
  assign tail_bits[2] = {tail2[2], tail2[1], tail2[0]};
  assign tail_bits[3] = {tail2[5], tail2[4], tail2[3]};
  assign tail_pos = i_kpi - POS_W'(TAIL_STEPS) + POS_W'(tail_index_r);
  assign tail_pos2 = tail_pos - 1'b1;

  always_ff @(posedge i_clk) begin
    if (state_r != TRELLIS_TAIL) begin
      tail_index_r <= '0;
    end else begin
      tail_index_r <= tail_index_r + 1'b1;
    end
  end

  // CODED-BIT WRITES
  logic [POS_W-1:0] sp_pos;
  logic [POS_W-1:0] p2_pos;
  logic sp_d0;
  logic sp_d1;
  logic p2_bit;

  always_comb begin
    if (state_r == TRELLIS_TAIL) begin
      o_sp_wr = 1'b1;
      sp_pos  = tail_pos;
      sp_d0   = tail_bits[tail_index_r][0];
      sp_d1   = tail_bits[tail_index_r][1];
      o_p2_wr = 1'b1;
      p2_pos  = tail_pos2;
      p2_bit  = tail_bits[tail_index_r][2];
    end else begin
      o_sp_wr = step1;
      sp_pos  = pos1_r;
      sp_d0   = bit1;
      sp_d1   = next1[0];
      o_p2_wr = pi_read_r;
      p2_pos  = pos2_r;
      p2_bit  = next2[0];
    end
  end

  coded_place_t sp_place;
  coded_place_t p2_place;

  assign sp_place   = coded_place(sp_pos);
  assign p2_place   = coded_place(p2_pos);
  assign o_sp_addr  = sp_place.addr;
  assign o_sp_wdata = {CHUNK_ROWS'(sp_d1) << sp_place.row, CHUNK_ROWS'(sp_d0) << sp_place.row};
  assign o_sp_wmask = {2{CHUNK_ROWS'(1) << sp_place.row}};
  assign o_p2_addr  = p2_place.addr;
  assign o_p2_wdata = CHUNK_ROWS'(p2_bit) << p2_place.row;
  assign o_p2_wmask = CHUNK_ROWS'(1) << p2_place.row;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == TRELLIS_IDLE);

  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(nat_read && pi_read));

  a_pi_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pi_read |-> i_qpp_pi < i_k);

  a_encoders_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == TRELLIS_RUN |-> count1_r <= i_k && count2_r <= i_k && issued2_r <= i_k);

  a_position_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == TRELLIS_RUN |-> pos1_r < i_kpi && pos2_r < i_kpi);
`endif

endmodule

// Soft-buffer read commands of one walk and the ring of stored bytes they fill.
module stn_ratedm_sbread
  import stn_pkg::*;
  import stn_ratedm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // WALK
    input  logic                  i_clear,     // job start
    input  logic                  i_setup,     // walk start
    input  logic                  i_enable,    // the walk combines with a stored soft buffer
    input  logic [AXI_ADDR_W-1:0] i_base,
    input  logic [      CB_W-1:0] i_k0,
    input  logic [      CB_W-1:0] i_ncb,
    input  logic                  i_active,
    input  logic                  i_stop,      // an error ends the job
    input  logic                  i_hold,      // an error is reported in this cycle
    output logic                  o_complete,
    output logic                  o_idle,

    // SOFT-BUFFER READ STREAM
    output logic                   o_cmd_valid,
    input  logic                   i_cmd_ready,
    output logic [ AXI_ADDR_W-1:0] o_cmd_addr,
    output logic [DMA_BYTES_W-1:0] o_cmd_bytes,
    input  logic                   i_beat_valid,
    output logic                   o_beat_ready,
    input  logic [ AXI_DATA_W-1:0] i_beat_data,
    input  logic                   i_done,
    input  logic                   i_err,
    output logic                   o_abort,

    // STORED BYTES TOWARD THE WALK
    output logic [RING_PTR_W:0] o_avail,  // bytes of the current command, at most the ring
    output logic [RING_PTR_W-1:0] o_read_ptr,
    input logic i_consume,
    input logic [LANE_COUNT_W-1:0] i_consume_count,

    // BYTES OF ONE GROUP, lane k at the pointer plus k
    input  logic [ RING_PTR_W-1:0] i_gather_ptr,
    output llr_t [GROUP_LANES-1:0] o_gather
);

  localparam int unsigned WORD_IDX_W = $clog2(RING_WORDS);
  localparam int unsigned OCCUPANCY_W = $clog2(RING_WORDS + 1);
  localparam int unsigned POSITION_W = CB_W + 2;

  // Positions count bytes of the two commands back to back, the second one starting in a new
  // word, so ring byte p holds position p mod RING_BYTES.
  llr_t [RING_BYTES-1:0] byte_r;

  // COMMANDS
  logic cmd_valid_r;
  logic command_r;  // the command offered: 0 from k0 to Ncb, 1 from 0 to k0
  logic [AXI_ADDR_W-1:0] base_r;
  logic [AXI_ADDR_W-1:0] cmd_addr_r;
  logic [DMA_BYTES_W-1:0] cmd_bytes_r;
  logic [1:0] held_r;  // commands accepted and not yet done
  logic first_done_r;  // the first command ended without error
  logic complete_r;
  logic abort_sent_r;
  logic live;
  logic accept;
  logic [WORD_OFFSET_W-1:0] tail_lane;

  // RING
  logic [POSITION_W-1:0] read_pos_r;
  logic [POSITION_W-1:0] read_pos_nxt;
  logic [POSITION_W-1:0] write_pos_r;  // eight times the beats received
  logic [POSITION_W-1:0] tail_end_r;
  logic [POSITION_W-1:0] head_start_r;
  logic [POSITION_W-1:0] head_end_r;
  logic head_r;
  logic head_nxt;
  logic [OCCUPANCY_W-1:0] occupancy_r;
  logic [OCCUPANCY_W-1:0] occupancy_nxt;
  logic ready_r;

  logic push;
  logic [POSITION_W-1:0] command_end;
  logic [POSITION_W-1:0] limit;
  logic [POSITION_W-1:0] tail_end;
  logic [POSITION_W-1:0] head_start;
  logic [POSITION_W-1:0] advanced;
  logic [WORD_IDX_W-1:0] write_word;
  logic [POSITION_W-WORD_OFFSET_W-1:0] words_pushed;
  logic [POSITION_W-WORD_OFFSET_W-1:0] words_read;

  // COMMANDS
  assign accept = o_cmd_valid && i_cmd_ready;

  // The second command is offered once the first is accepted, so its bursts follow at once
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_valid_r  <= 1'b0;
      command_r    <= 1'b0;
      held_r       <= '0;
      first_done_r <= 1'b0;
      complete_r   <= 1'b0;
      abort_sent_r <= 1'b0;
    end else if (i_clear) begin
      cmd_valid_r  <= 1'b0;
      command_r    <= 1'b0;
      held_r       <= '0;
      first_done_r <= 1'b0;
      complete_r   <= 1'b0;
      abort_sent_r <= 1'b0;
    end else begin
      if (i_setup && i_enable && !i_stop && !i_hold) begin
        cmd_valid_r  <= 1'b1;
        command_r    <= 1'b0;
        first_done_r <= 1'b0;
        complete_r   <= 1'b0;
      end
      held_r <= held_r + 2'(accept) - 2'(i_done);
      if (o_abort) begin
        abort_sent_r <= 1'b1;
      end

      // A command accepted with the abort still needs one of its own
      if (accept) begin
        abort_sent_r <= 1'b0;
        if (!command_r && !i_stop && !i_hold) begin
          command_r <= 1'b1;
        end else begin
          cmd_valid_r <= 1'b0;
        end
      end

      if (i_done && !i_err && !i_stop && !i_hold) begin
        if (first_done_r) begin
          complete_r <= 1'b1;
        end else begin
          first_done_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_setup) begin
      base_r      <= i_base;
      cmd_addr_r  <= i_base + AXI_ADDR_W'(i_k0);
      cmd_bytes_r <= DMA_BYTES_W'(i_ncb - i_k0);
    end else if (accept && !command_r) begin
      cmd_addr_r  <= base_r;
      cmd_bytes_r <= DMA_BYTES_W'(i_k0);
    end
  end

  // A command waiting for its ready is held until accepted and then aborted
  assign live = held_r != '0;
  assign o_cmd_valid = i_rst_n && cmd_valid_r;
  assign o_cmd_addr = cmd_addr_r;
  assign o_cmd_bytes = cmd_bytes_r;
  assign o_abort = i_rst_n && i_stop && live && !abort_sent_r && !i_done;
  assign o_complete = complete_r;
  assign o_idle = !cmd_valid_r && !live;

  // SET-UP
  assign tail_lane = i_base[WORD_OFFSET_W-1:0] + i_k0[WORD_OFFSET_W-1:0];
  assign tail_end = POSITION_W'(tail_lane) + POSITION_W'(i_ncb - i_k0);
  assign head_start = ((tail_end + POSITION_W'(AXI_STRB_W - 1)) &
                       ~POSITION_W'(AXI_STRB_W - 1)) + POSITION_W'(i_base[WORD_OFFSET_W-1:0]);

  // STREAM SIDE
  assign o_beat_ready = i_rst_n && i_active && (ready_r || i_stop);
  assign push = i_beat_valid && o_beat_ready && !i_stop;
  assign write_word = write_pos_r[WORD_OFFSET_W+:WORD_IDX_W];

  // WALK SIDE
  assign command_end = head_r ? head_end_r : tail_end_r;
  assign limit = (write_pos_r < command_end) ? write_pos_r : command_end;
  assign o_avail = (limit <= read_pos_r) ? '0 : (RING_PTR_W + 1)'(limit - read_pos_r);
  assign o_read_ptr = read_pos_r[RING_PTR_W-1:0];

  assign advanced = read_pos_r + POSITION_W'(i_consume_count);

  always_comb begin
    read_pos_nxt = read_pos_r;
    head_nxt = head_r;
    if (i_consume) begin
      read_pos_nxt = advanced;
      if (!head_r && (advanced == tail_end_r)) begin
        read_pos_nxt = head_start_r;
        head_nxt = 1'b1;
      end
    end
  end

  // A word is free once every position in it is read or skipped
  assign words_pushed = write_pos_r[POSITION_W-1:WORD_OFFSET_W] +
      (POSITION_W - WORD_OFFSET_W)'(push);
  assign words_read = read_pos_nxt[POSITION_W-1:WORD_OFFSET_W];
  assign occupancy_nxt = (words_pushed > words_read) ? OCCUPANCY_W'(words_pushed - words_read) : '0;

  for (genvar k = 0; k < GROUP_LANES; k++) begin : g_gather
    logic [RING_PTR_W-1:0] index;
    assign index = i_gather_ptr + RING_PTR_W'(k);
    assign o_gather[k] = byte_r[index];
  end

  // CONTROL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_pos_r   <= '0;
      write_pos_r  <= '0;
      tail_end_r   <= '0;
      head_start_r <= '0;
      head_end_r   <= '0;
      head_r       <= 1'b0;
      occupancy_r  <= '0;
      ready_r      <= 1'b0;
    end else if (i_setup) begin
      read_pos_r   <= POSITION_W'(tail_lane);
      write_pos_r  <= '0;
      tail_end_r   <= tail_end;
      head_start_r <= head_start;
      head_end_r   <= head_start + POSITION_W'(i_k0);
      head_r       <= 1'b0;
      occupancy_r  <= '0;
      ready_r      <= 1'b1;
    end else begin
      read_pos_r  <= read_pos_nxt;
      head_r      <= head_nxt;
      occupancy_r <= occupancy_nxt;
      ready_r     <= occupancy_nxt < OCCUPANCY_W'(RING_WORDS);
      if (push) begin
        write_pos_r <= write_pos_r + POSITION_W'(AXI_STRB_W);
      end
    end
  end

  // BYTES
  always_ff @(posedge i_clk) begin
    if (push) begin
      for (int unsigned i = 0; i < AXI_STRB_W; i++) begin
        byte_r[{write_word, WORD_OFFSET_W'(i)}] <= saturate_byte(i_beat_data[8*i+:8]);
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_cmd_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cmd_valid && !i_cmd_ready |=> o_cmd_valid && $stable(
      o_cmd_addr
  ) && $stable(
      o_cmd_bytes
  ));

  // At most the two commands of a walk are held
  a_cmd_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (held_r <= 2'd2) && !(o_cmd_valid && (held_r == 2'd2)) && !(i_done && (held_r == '0)));

  a_abort_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_abort || live);

  a_setup_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_setup && i_enable) || o_idle);

  a_k0_below_ncb :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_setup || (i_k0 < i_ncb));

  a_consume_available :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_consume || ((RING_PTR_W + 1)'(i_consume_count) <= o_avail));

  a_consume_within_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_consume || (advanced <= command_end));

  a_no_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !push || (occupancy_r < OCCUPANCY_W'(RING_WORDS)));

  a_occupancy_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(occupancy_r) <= RING_WORDS);

  a_write_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !push || (write_pos_r < head_end_r));
`endif

endmodule

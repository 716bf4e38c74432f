// One read stream of the DMA: command split, buffer reservation, delivery and drain.
module stn_dma_rd_stream
  import stn_pkg::*;
  import stn_dma_pkg::*;
#(
    parameter int unsigned BUFFER_BEATS = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // CLIENT COMMAND
    input  logic                   i_cmd_valid,
    output logic                   o_cmd_ready,
    input  logic [ AXI_ADDR_W-1:0] i_cmd_addr,
    input  logic [DMA_BYTES_W-1:0] i_cmd_bytes,

    // CLIENT DATA
    output logic                  o_valid,
    input  logic                  i_ready,
    output logic [AXI_DATA_W-1:0] o_data,
    output logic                  o_last,
    output logic                  o_done,
    output logic                  o_err,
    input  logic                  i_abort,

    // BURST REQUEST
    output logic                   o_req_valid,
    output logic [WORD_ADDR_W-1:0] o_req_addr,
    output logic [    BURST_W-1:0] o_req_beats,
    input  logic                   i_req_grant,

    // READ BEATS OF THIS STREAM
    input logic                  i_beat_valid,
    input logic [AXI_DATA_W-1:0] i_beat_data,
    input logic                  i_beat_err
);

  localparam int unsigned CREDIT_W = $clog2(BUFFER_BEATS + 1);
  localparam logic [CREDIT_W-1:0] ALL_CREDITS = CREDIT_W'(BUFFER_BEATS);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_RUN,
    ST_DRAIN
  } state_e;

  state_e state_r;
  state_e state_nxt;
  logic [WORD_ADDR_W-1:0] word_addr_r;  // next burst
  logic [WORD_ADDR_W-1:0] word_addr_nxt;
  logic [CMD_BEATS_W-1:0] issue_left_r;  // beats not yet requested
  logic [CMD_BEATS_W-1:0] issue_left_nxt;
  logic [CMD_BEATS_W-1:0] deliver_left_r;  // beats not yet handed to the client
  logic [CMD_BEATS_W-1:0] deliver_left_nxt;
  logic [CREDIT_W-1:0] credit_r;  // buffer entries not reserved by a burst
  logic [CREDIT_W-1:0] credit_nxt;
  logic err_r;
  logic err_nxt;
  logic done_r;
  logic done_nxt;

  logic cmd_accept;
  logic beat_push;
  logic beat_drop;
  logic buffer_push_ready;
  logic buffer_pop_valid;
  logic buffer_pop;
  logic [AXI_DATA_W-1:0] buffer_pop_data;
  logic [CREDIT_W-1:0] buffer_count;
  logic deliver;
  logic deliver_last;

  // CLIENT SIDE
  assign o_cmd_ready = i_rst_n && (state_r == ST_IDLE);
  assign cmd_accept = i_cmd_valid && o_cmd_ready;

  assign o_valid = buffer_pop_valid && (state_r == ST_RUN);
  assign o_data = buffer_pop_data;
  assign o_last = deliver_left_r == CMD_BEATS_W'(1);
  assign o_done = done_r;
  assign o_err = done_r && err_r;

  assign deliver = o_valid && i_ready;
  assign deliver_last = deliver && o_last;

  // A drained command's beats are popped and thrown away
  assign buffer_pop = deliver || (buffer_pop_valid && (state_r == ST_DRAIN));

  // BURST REQUEST
  assign o_req_addr = word_addr_r;
  assign o_req_beats = burst_beats(word_addr_r[PAGE_W-1:0], issue_left_r);
  assign o_req_valid = (state_r == ST_RUN) && (issue_left_r != '0) &&
      (credit_r >= CREDIT_W'(o_req_beats));

  // READ BEATS
  // The beat with the error response is buffered too and goes with the drain
  assign beat_push = i_beat_valid && (state_r == ST_RUN);
  assign beat_drop = i_beat_valid && !beat_push;

  // COMMAND STATE
  always_comb begin
    state_nxt        = state_r;
    word_addr_nxt    = word_addr_r;
    issue_left_nxt   = issue_left_r;
    deliver_left_nxt = deliver_left_r;
    credit_nxt       = credit_r;
    err_nxt          = err_r;
    done_nxt         = 1'b0;

    if (i_req_grant) begin
      word_addr_nxt  = word_addr_r + WORD_ADDR_W'(o_req_beats);
      issue_left_nxt = issue_left_r - CMD_BEATS_W'(o_req_beats);
    end

    if (deliver) begin
      deliver_left_nxt = deliver_left_r - 1'b1;
    end

    credit_nxt = credit_r + CREDIT_W'(buffer_pop) + CREDIT_W'(beat_drop) -
        (i_req_grant ? CREDIT_W'(o_req_beats) : '0);

    if (i_beat_valid && i_beat_err) begin
      err_nxt = 1'b1;
    end

    case (state_r)
      ST_IDLE: begin
        if (cmd_accept) begin
          state_nxt        = ST_RUN;
          word_addr_nxt    = i_cmd_addr[AXI_ADDR_W-1:WORD_OFFSET_W];
          issue_left_nxt   = command_beats(i_cmd_addr[WORD_OFFSET_W-1:0], i_cmd_bytes);
          deliver_left_nxt = command_beats(i_cmd_addr[WORD_OFFSET_W-1:0], i_cmd_bytes);
          err_nxt          = 1'b0;
        end
      end
      ST_RUN: begin
        if (deliver_last) begin
          state_nxt = ST_IDLE;
          done_nxt  = 1'b1;
        end else if (i_abort || (i_beat_valid && i_beat_err)) begin
          state_nxt = ST_DRAIN;
        end
      end
      ST_DRAIN: begin
        // Every credit back means no burst in flight and an empty buffer
        if (credit_r == ALL_CREDITS) begin
          state_nxt = ST_IDLE;
          done_nxt  = 1'b1;
        end
      end
      default: begin
        state_nxt = ST_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= ST_IDLE;
      word_addr_r    <= '0;
      issue_left_r   <= '0;
      deliver_left_r <= '0;
      credit_r       <= ALL_CREDITS;
      err_r          <= 1'b0;
      done_r         <= 1'b0;
    end else begin
      state_r        <= state_nxt;
      word_addr_r    <= word_addr_nxt;
      issue_left_r   <= issue_left_nxt;
      deliver_left_r <= deliver_left_nxt;
      credit_r       <= credit_nxt;
      err_r          <= err_nxt;
      done_r         <= done_nxt;
    end
  end

  // BEAT BUFFER
  stn_dma_buffer #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(BUFFER_BEATS)
  ) u_buffer (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(beat_push),
      .o_push_ready(buffer_push_ready),
      .i_push_data (i_beat_data),
      .o_pop_valid (buffer_pop_valid),
      .i_pop_ready (buffer_pop),
      .o_pop_data  (buffer_pop_data),
      .o_count     (buffer_count)
  );

  // ASSERTIONS
  // The request compares the burst length in the buffer's count width
  if (BUFFER_BEATS < BURST_BEATS_MAX) begin : g_buffer_holds_burst
    $error("BUFFER_BEATS must hold a whole burst");
  end

`ifndef SYNTHESIS
  logic [CREDIT_W-1:0] in_flight_r;  // beats requested and not yet received

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight_r <= '0;
    end else begin
      in_flight_r <= in_flight_r + (i_req_grant ? CREDIT_W'(o_req_beats) : '0) -
          CREDIT_W'(i_beat_valid);
    end
  end

  a_command_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !cmd_accept || (i_cmd_bytes != '0));

  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !beat_push || buffer_push_ready);

  a_beat_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_beat_valid || (in_flight_r != '0));

  a_beats_accounted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(credit_r) + 32'(in_flight_r) + 32'(buffer_count) == BUFFER_BEATS);

  a_no_excess_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r != ST_RUN) || (issue_left_r <= deliver_left_r));

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_req_grant || o_req_valid);

  a_idle_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r != ST_IDLE) || (credit_r == ALL_CREDITS));

  a_client_valid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready && !i_abort && !(i_beat_valid && i_beat_err)
      |=> o_valid && $stable(
      o_data
  ) && $stable(
      o_last
  ));

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);
`endif

endmodule

// Double-buffered column buffers and their drain into the four banks of the LLR set.
module stn_ratedm_colbuf
  import stn_pkg::*;
  import stn_ratedm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // JOB
    input  logic                   i_clear,
    output logic [COL_BUFFERS-1:0] o_buf_free,
    output logic                   o_idle,

    // FILL SIDE
    input logic                                      i_claim,
    input logic                                      i_claim_buffer,
    input logic                                      i_claim_parity,
    input stream_geom_t                              i_claim_a,
    input stream_geom_t                              i_claim_b,
    input logic         [CB_RAMS-1:0]                i_cb_wr,
    input logic         [CB_RAMS-1:0][CB_ADDR_W-1:0] i_cb_addr,
    input llr_t         [CB_RAMS-1:0]                i_cb_data,
    input logic                                      i_filled,
    input logic                                      i_filled_buffer,

    // LOAD PORTS
    output logic       [LANES-1:0]            o_ld1_valid,
    output llr_field_e [LANES-1:0]            o_ld1_field,
    output logic       [LANES-1:0][ROW_W-1:0] o_ld1_row,
    output llr_t       [LANES-1:0]            o_ld1_value,
    output logic       [LANES-1:0]            o_ld2_valid,
    output logic       [LANES-1:0][ROW_W-1:0] o_ld2_row,
    output llr_t       [LANES-1:0]            o_ld2_value
);

  localparam logic [CB_ADDR_W-1:0] BUFFER_BASE = CB_ADDR_W'(SLOTS_MAX);
  // The walk writes a claimed buffer three cycles after its claim at the earliest
  localparam int unsigned CLAIM_LEAD = 3;

  typedef enum logic [1:0] {
    BUF_FREE,
    BUF_FILLING,
    BUF_FULL
  } buf_state_e;

  // Rows of one column per bank and their first bank row, mod 32
  typedef struct packed {
    logic                               parity;
    logic [LANES-1:0][CB_SLOT_W-1:0]    length_a;
    logic [LANES-1:0][COL_OFFSET_W-1:0] offset_a;
    logic [LANES-1:0][CB_SLOT_W-1:0]    length_b;
    logic [LANES-1:0][COL_OFFSET_W-1:0] offset_b;
  } column_desc_t;

  buf_state_e [COL_BUFFERS-1:0] state_r;
  column_desc_t [COL_BUFFERS-1:0] desc_r;
  logic [COL_BUFFERS-1:0][CB_SLOT_W-1:0] longest_r;
  logic [COL_BUFFERS-1:0][CB_SLOT_W-1:0] longest_nxt;
  column_desc_t claim_desc;

  logic [COL_BUFFERS-1:0] reclaimed_r;  // claimed again while its last slots drain
  logic [COL_BUFFERS-1:0] free_soon;
  logic drain_buffer_r;
  logic [CB_SLOT_W-1:0] slot_r;
  column_desc_t drain_desc_r;
  logic [CB_SLOT_W-1:0] drain_longest_r;
  logic draining;
  logic last_slot;
  column_desc_t desc;
  logic [CB_SLOT_W-1:0] longest;
  logic [CB_RAMS-1:0] rd;
  logic [CB_ADDR_W-1:0] raddr;
  llr_t [CB_RAMS-1:0] rdata;

  // READ STAGE
  logic [LANES-1:0] read_valid_a_r;
  logic [LANES-1:0] read_valid_b_r;
  logic [LANES-1:0][ROW_W-1:0] read_row_a_r;
  logic [LANES-1:0][ROW_W-1:0] read_row_b_r;
  logic read_parity_r;
  logic read_set_r;
  logic [BANK_W-1:0] read_turn_r;
  logic [LANES-1:0] ld1_valid_r;
  logic [LANES-1:0] ld2_valid_r;

  // DESCRIPTORS
  always_comb begin
    claim_desc = '0;
    claim_desc.parity = i_claim_parity;
    for (int unsigned b = 0; b < LANES; b++) begin
      claim_desc.length_a[b] = CB_SLOT_W'(i_claim_a.start[b+1] - i_claim_a.start[b]);
      claim_desc.offset_a[b] = i_claim_a.offset[b];
      claim_desc.length_b[b] = CB_SLOT_W'(i_claim_b.start[b+1] - i_claim_b.start[b]);
      claim_desc.offset_b[b] = i_claim_b.offset[b];
    end
  end

  // The drain of a buffer starts several cycles after its claim, so the longest bank
  // is taken from the stored descriptor a cycle later.
  always_comb begin
    for (int unsigned k = 0; k < 2; k++) begin
      longest_nxt[k] = '0;
      for (int unsigned b = 0; b < LANES; b++) begin
        if (desc_r[k].length_a[b] > longest_nxt[k]) begin
          longest_nxt[k] = desc_r[k].length_a[b];
        end
        if (desc_r[k].parity && (desc_r[k].length_b[b] > longest_nxt[k])) begin
          longest_nxt[k] = desc_r[k].length_b[b];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    longest_r <= longest_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (i_claim) begin
      desc_r[i_claim_buffer] <= claim_desc;
    end
  end

  // BUFFER STATES
  // The descriptor of the buffer being drained is copied at its first slot, so the walk
  // can claim the buffer again during its last slots.
  assign draining = state_r[drain_buffer_r] == BUF_FULL;
  assign desc = (slot_r == '0) ? desc_r[drain_buffer_r] : drain_desc_r;
  assign longest = (slot_r == '0) ? longest_r[drain_buffer_r] : drain_longest_r;
  assign last_slot = (32'(slot_r) + 1) >= 32'(longest);

  for (genvar k = 0; k < 2; k++) begin : g_free
    assign free_soon[k] = draining && (drain_buffer_r == k) && !reclaimed_r[k] &&
        ((32'(slot_r) + CLAIM_LEAD) >= 32'(longest));
    assign o_buf_free[k] = (state_r[k] == BUF_FREE) || free_soon[k];
  end

  always_ff @(posedge i_clk) begin
    if (draining && (slot_r == '0)) begin
      drain_desc_r    <= desc_r[drain_buffer_r];
      drain_longest_r <= longest_r[drain_buffer_r];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      state_r[0]     <= BUF_FREE;
      state_r[1]     <= BUF_FREE;
      reclaimed_r    <= '0;
      drain_buffer_r <= 1'b0;
      slot_r         <= '0;
    end else begin
      if (i_claim && (state_r[i_claim_buffer] == BUF_FREE)) begin
        state_r[i_claim_buffer] <= BUF_FILLING;
      end
      if (i_filled) begin
        state_r[i_filled_buffer] <= BUF_FULL;
      end
      if (draining) begin
        if (last_slot) begin
          drain_buffer_r <= !drain_buffer_r;
          slot_r <= '0;
          reclaimed_r[drain_buffer_r] <= 1'b0;
          if (reclaimed_r[drain_buffer_r] || (i_claim && (i_claim_buffer == drain_buffer_r))) begin
            state_r[drain_buffer_r] <= BUF_FILLING;
          end else begin
            state_r[drain_buffer_r] <= BUF_FREE;
          end
        end else begin
          slot_r <= slot_r + 1'b1;
          if (i_claim && (i_claim_buffer == drain_buffer_r)) begin
            reclaimed_r[drain_buffer_r] <= 1'b1;
          end
        end
      end
    end
  end

  // READS
  // Slot t of bank b sits in sub-bank (b + t) mod 4, so one address serves all four banks.
  assign raddr = (drain_buffer_r ? BUFFER_BASE : '0) +
      (desc.parity ? CB_ADDR_W'(slot_r) : CB_ADDR_W'({slot_r[CB_SLOT_W-1:3], slot_r[1:0]}));

  always_comb begin
    rd = '0;
    for (int unsigned s = 0; s < SUBBANKS; s++) begin
      logic [BANK_W-1:0] bank;
      bank = BANK_W'(s) - slot_r[BANK_W-1:0];
      if (desc.parity) begin
        rd[s] = draining && (slot_r < desc.length_a[bank]);
        rd[SUBBANKS+s] = draining && (slot_r < desc.length_b[bank]);
      end else begin
        rd[{slot_r[2], BANK_W'(s)}] = draining && (slot_r < desc.length_a[bank]);
      end
    end
  end

  for (genvar m = 0; m < CB_RAMS; m++) begin : g_ram
    stn_ram_2p #(
        .DEPTH(CB_DEPTH),
        .WIDTH(CH_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_wr   (i_rst_n && i_cb_wr[m]),
        .i_waddr(i_cb_addr[m]),
        .i_wdata(i_cb_data[m]),
        .i_wmask({CH_W{1'b1}}),
        .i_rd   (i_rst_n && rd[m]),
        .i_raddr(raddr),
        .o_rdata(rdata[m])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      read_valid_a_r <= '0;
      read_valid_b_r <= '0;
    end else begin
      for (int unsigned b = 0; b < LANES; b++) begin
        read_valid_a_r[b] <= draining && (slot_r < desc.length_a[b]);
        read_valid_b_r[b] <= draining && desc.parity && (slot_r < desc.length_b[b]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned b = 0; b < LANES; b++) begin
      read_row_a_r[b] <= ROW_W'({slot_r, desc.offset_a[b]});
      read_row_b_r[b] <= ROW_W'({slot_r, desc.offset_b[b]});
    end
    read_parity_r <= desc.parity;
    read_set_r    <= !desc.parity && slot_r[2];
    read_turn_r   <= slot_r[BANK_W-1:0];
  end

  // LOAD PORTS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      ld1_valid_r <= '0;
      ld2_valid_r <= '0;
    end else begin
      ld1_valid_r <= read_valid_a_r;
      ld2_valid_r <= read_valid_b_r;
    end
  end

  assign o_ld1_valid = i_rst_n ? ld1_valid_r : '0;
  assign o_ld2_valid = i_rst_n ? ld2_valid_r : '0;

  // Bank b of slot t comes from sub-bank (b + t) mod 4
  for (genvar b = 0; b < LANES; b++) begin : g_bank
    logic [BANK_W-1:0] sub;
    assign sub = BANK_W'(b) + read_turn_r;

    always_ff @(posedge i_clk) begin
      o_ld1_field[b] <= read_parity_r ? LLR_FIELD_PAR1 : LLR_FIELD_SYS;
      o_ld1_row[b]   <= read_row_a_r[b];
      o_ld1_value[b] <= rdata[{read_set_r, sub}];
      o_ld2_row[b]   <= read_row_b_r[b];
      o_ld2_value[b] <= rdata[{1'b1, sub}];
    end
  end

  assign o_idle = (state_r[0] == BUF_FREE) && (state_r[1] == BUF_FREE) && (read_valid_a_r == '0) &&
      (read_valid_b_r == '0) && (ld1_valid_r == '0) && (ld2_valid_r == '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_claim_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_claim || o_buf_free[i_claim_buffer]);

  a_fill_claimed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_filled || (state_r[i_filled_buffer] == BUF_FILLING));

  // Writes go only to a buffer being filled
  for (genvar m = 0; m < CB_RAMS; m++) begin : g_write_check
    a_write_filling :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_cb_wr[m] || (state_r[i_cb_addr[m] >= BUFFER_BASE] == BUF_FILLING));
  end

  a_slot_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !draining || (32'(slot_r) < SLOTS_MAX));

  a_rows_in_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !draining || (32'(longest) <= SLOTS_MAX));
`endif

endmodule

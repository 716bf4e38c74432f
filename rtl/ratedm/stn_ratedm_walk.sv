// Walk of the circular buffer from k0 in groups of positions, into the column buffers.
module stn_ratedm_walk
  import stn_pkg::*;
  import stn_ratedm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // JOB
    input  logic                                      i_clear,
    input  logic                                      i_init,
    input  logic      [   WALK_COL_W-1:0]             i_start_col,
    input  logic      [         CB_W-1:0]             i_first_left,  // Ncb - k0
    input  logic      [         CB_W-1:0]             i_ncb,
    input  logic      [       ROWS_W-1:0]             i_rows,
    input  job_geom_t                                 i_job,
    input  logic      [SUBBLOCK_COLS-1:0][PERM_W-1:0] i_perm,
    input  logic                                      i_stop,
    output logic                                      o_finished,

    // CHANNEL BYTES
    input  logic [        CB_W-1:0]                 i_avail,
    input  logic [        CB_W-1:0]                 i_left,
    input  logic [  RING_PTR_W-1:0]                 i_read_ptr,
    output logic                                    o_consume,
    output logic [LANE_COUNT_W-1:0]                 o_consume_count,
    output logic [  RING_PTR_W-1:0]                 o_gather_ptr,
    output logic [ GROUP_LANES-1:0][LANE_IDX_W-1:0] o_gather_rank,
    input  llr_t [ GROUP_LANES-1:0]                 i_gather,

    // STORED SOFT-BUFFER BYTES
    input  logic                    i_sb_read,           // this walk combines stored bytes
    input  logic [    RING_PTR_W:0] i_sb_avail,
    input  logic [  RING_PTR_W-1:0] i_sb_read_ptr,
    output logic                    o_sb_consume,
    output logic [LANE_COUNT_W-1:0] o_sb_consume_count,
    output logic [  RING_PTR_W-1:0] o_sb_gather_ptr,
    input  llr_t [ GROUP_LANES-1:0] i_sb_gather,

    // SOFT-BUFFER BYTES
    output logic [LANE_COUNT_W-1:0] o_issue_count,
    input  logic                    i_issue_ok,
    input  logic                    i_issue_end,
    output logic                    o_issue,
    output logic                    o_sb_valid,
    output logic [LANE_COUNT_W-1:0] o_sb_count,
    output llr_t [ GROUP_LANES-1:0] o_sb_bytes,
    output logic                    o_sb_end,

    // COLUMN BUFFERS
    input  logic         [COL_BUFFERS-1:0]                i_buf_free,
    output logic                                          o_claim,
    output logic                                          o_claim_buffer,
    output logic                                          o_claim_parity,
    output stream_geom_t                                  o_claim_a,
    output stream_geom_t                                  o_claim_b,
    output logic         [    CB_RAMS-1:0]                o_cb_wr,
    output logic         [    CB_RAMS-1:0][CB_ADDR_W-1:0] o_cb_addr,
    output llr_t         [    CB_RAMS-1:0]                o_cb_data,
    output logic                                          o_filled,
    output logic                                          o_filled_buffer,

    // TAIL VALUES, port 0 for streams 0 and 1, port 1 for stream 2
    output logic [1:0]                 o_tail_wr,
    output logic [1:0][TAIL_IDX_W-1:0] o_tail_idx,
    output llr_t [1:0]                 o_tail_value
);

  localparam int unsigned COUNT_W = WALK_COL_W + 1;
  localparam logic [WALK_COL_W-1:0] LAST_COL = WALK_COL_W'(WALK_COLUMNS - 1);
  localparam logic [CB_ADDR_W-1:0] BUFFER_BASE = CB_ADDR_W'(SLOTS_MAX);
  localparam logic [2:0] REGION_TAIL = 3'd5;
  localparam llr_t FILLER_SYS = llr_t'(CH_MAX);  // strongest zero LLR
  localparam llr_t FILLER_PAR = '0;

  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_PRIME,
    WALK_RUN
  } walk_state_e;

  // Group after issue, with the byte ring pointer of its first data lane
  typedef struct packed {
    group_t                 group;
    logic [GROUP_LANES-1:0] take;
    logic [RING_PTR_W-1:0]  ptr;
    logic [RING_PTR_W-1:0]  sb_ptr;
    logic                   sb_end;
  } issued_t;

  // COLUMN STATE (A0)
  walk_state_e state_r;
  logic prime_second_r;
  logic [WALK_COL_W-1:0] col_r;
  logic [COUNT_W-1:0] col_count_r;
  logic [ROWS_W-1:0] row_r;
  logic signed [CB_W:0] left_r;  // Ncb minus the position of the group's first lane
  logic buffer_r;
  logic claimed_r;
  col_geom_t geom_r;
  col_geom_t geom_next_r;

  logic advance;
  logic [WALK_COL_W-1:0] col_ahead;
  col_geom_t geom_ahead;

  // GROUP FORMATION (A0)
  logic [2:0] region_a;
  logic [2:0] region_b;
  logic [ROWS_W-1:0] bound_a;
  logic [ROWS_W-1:0] bound_b;
  logic [ROWS_W-1:0] bound;
  logic [ROWS_W-1:0] span;
  logic [ROWS_W-1:0] rows_taken;
  logic [ROWS_W-1:0] row_next;
  logic [ROWS_W-1:0] filler_rows;
  logic [LANE_COUNT_W-1:0] positions;
  logic col_end;
  stream_place_t place_a;
  stream_place_t place_b;
  group_t group;
  logic walking;
  logic a0_fire;

  // ISSUE (A1)
  group_t group_r;
  logic group_valid_r;
  logic [LANE_COUNT_W-1:0] take_count;
  logic [GROUP_LANES-1:0] take;
  logic stored_ok;
  logic a1_issue;

  // VALUES (B)
  issued_t issued_r;
  logic issued_valid_r;
  llr_t [GROUP_LANES-1:0] stored;
  llr_t [GROUP_LANES-1:0] combined;
  llr_t [GROUP_LANES-1:0] set_value;
  llr_t [GROUP_LANES-1:0] sb_value;
  logic [GROUP_LANES-1:0] lane_wr;
  logic [GROUP_LANES-1:0][CB_RAM_IDX_W-1:0] lane_ram;
  logic [GROUP_LANES-1:0][CB_ADDR_W-1:0] lane_addr;
  logic [CB_RAMS-1:0] cb_wr;
  logic [CB_RAMS-1:0][CB_ADDR_W-1:0] cb_addr;
  llr_t [CB_RAMS-1:0] cb_data;
  logic [1:0] tail_wr;
  logic [1:0][TAIL_IDX_W-1:0] tail_idx;

  // WRITES (C)
  logic [CB_RAMS-1:0] cb_wr_r;
  logic [CB_RAMS-1:0][CB_ADDR_W-1:0] cb_addr_r;
  llr_t [CB_RAMS-1:0] cb_data_r;
  logic filled_r;
  logic filled_buffer_r;
  logic [1:0] tail_wr_r;
  logic [1:0][TAIL_IDX_W-1:0] tail_idx_r;
  llr_t [1:0] tail_value_r;
  logic sb_valid_r;
  logic [LANE_COUNT_W-1:0] sb_count_r;
  llr_t [GROUP_LANES-1:0] sb_bytes_r;
  logic sb_end_r;

  // First row of a bank region and first row after a region
  function automatic logic [ROWS_W-1:0] region_start(input logic [LANES-1:0][ROWS_W-1:0] start,
                                                     input logic [2:0] region);
    case (region)
      3'd1: return start[0];
      3'd2: return start[1];
      3'd3: return start[2];
      default: return start[3];
    endcase
  endfunction

  function automatic logic [ROWS_W-1:0] region_end(input logic [THRESHOLDS-1:0][ROWS_W-1:0] start,
                                                   input logic [2:0] region,
                                                   input logic [ROWS_W-1:0] rows);
    case (region)
      3'd0: return start[0];
      3'd1: return start[1];
      3'd2: return start[2];
      3'd3: return start[3];
      3'd4: return start[4];
      default: return rows;
    endcase
  endfunction

  // COLUMN SEQUENCE
  // The geometry of the next column is kept ready, so a column change costs no cycle.
  assign advance = (state_r == WALK_PRIME) || (a0_fire && col_end);
  assign col_ahead = col_r + WALK_COL_W'(2);
  assign geom_ahead = column_geometry(
      col_ahead[WALK_COL_W-1], i_perm[col_ahead[PERM_W-1:0]], i_job
  );

  always_ff @(posedge i_clk) begin
    if (advance) begin
      geom_r      <= geom_next_r;
      geom_next_r <= geom_ahead;
    end
  end

  // GROUP FORMATION
  assign region_a = region_of(geom_r.a.start, row_r);
  assign region_b = region_of(geom_r.b.start, row_r);
  assign bound_a = region_end(geom_r.a.start, region_a, i_rows);
  assign bound_b = region_end(geom_r.b.start, region_b, i_rows);
  assign bound = (geom_r.parity && (bound_b < bound_a)) ? bound_b : bound_a;
  assign span = bound - row_r;

  always_comb begin
    rows_taken = span;
    if (geom_r.parity && (span > ROWS_W'(PAR_GROUP_ROWS))) begin
      rows_taken = ROWS_W'(PAR_GROUP_ROWS);
    end else if (span > ROWS_W'(SYS_GROUP_ROWS)) begin
      rows_taken = ROWS_W'(SYS_GROUP_ROWS);
    end
  end

  assign row_next = row_r + rows_taken;
  assign col_end = row_next == i_rows;
  assign positions = geom_r.parity ? LANE_COUNT_W'({rows_taken, 1'b0}) : LANE_COUNT_W'(rows_taken);
  assign filler_rows = (geom_r.filler_end > row_r) ? geom_r.filler_end - row_r : '0;

  always_comb begin
    place_a = '0;
    place_a.tail = geom_r.a.offset[THRESHOLDS-1][TAIL_OFFSET_W-1:0];
    if (region_a == '0) begin
      place_a.place = PLACE_NULL;
    end else if (region_a == REGION_TAIL) begin
      place_a.place = PLACE_TAIL;
    end else begin
      place_a.place = PLACE_BANK;
      place_a.bank  = BANK_W'(region_a - 3'd1);
      place_a.slot  = CB_SLOT_W'(row_r - region_start(geom_r.a.start[LANES-1:0], region_a));
    end

    place_b = '0;
    place_b.tail = geom_r.b.offset[THRESHOLDS-1][TAIL_OFFSET_W-1:0];
    if ((region_b == '0) || ((region_b == REGION_TAIL) && geom_r.wrap_b)) begin
      place_b.place = PLACE_NULL;
    end else if (region_b == REGION_TAIL) begin
      place_b.place = PLACE_TAIL;
    end else begin
      place_b.place = PLACE_BANK;
      place_b.bank  = BANK_W'(region_b - 3'd1);
      place_b.slot  = CB_SLOT_W'(row_r - region_start(geom_r.b.start[LANES-1:0], region_b));
    end
  end

  always_comb begin
    logic [LANE_COUNT_W-1:0] rank;
    group = '0;
    group.parity = geom_r.parity;
    group.buffer = buffer_r;
    group.col_end = col_end;
    group.rows = LANE_COUNT_W'(rows_taken);
    group.a = place_a;
    group.b = place_b;
    if (left_r <= 0) begin
      group.sb_count = '0;
    end else if (left_r < $signed((CB_W + 1)'(positions))) begin
      group.sb_count = LANE_COUNT_W'(left_r);
    end else begin
      group.sb_count = positions;
    end

    rank = '0;
    for (int unsigned k = 0; k < GROUP_LANES; k++) begin
      logic [LANE_COUNT_W-1:0] row;
      logic lane_valid;
      logic second;
      row = geom_r.parity ? LANE_COUNT_W'(k >> 1) : LANE_COUNT_W'(k);
      second = geom_r.parity && k[0];
      lane_valid = row < LANE_COUNT_W'(rows_taken);
      if (second) begin
        group.null_pos[k] = lane_valid && (place_b.place == PLACE_NULL);
      end else begin
        group.filler[k] = lane_valid && (place_a.place == PLACE_BANK) &&
            (ROWS_W'(row) < filler_rows);
        group.null_pos[k] = lane_valid && ((place_a.place == PLACE_NULL) || group.filler[k]);
      end
      group.beyond[k] = lane_valid && ($signed((CB_W + 1)'(k)) >= left_r);
      group.data[k] = lane_valid && !group.null_pos[k] && !group.beyond[k];
      group.rank[k] = LANE_IDX_W'(rank);
      rank = rank + LANE_COUNT_W'(group.data[k]);
    end
    group.data_count = rank;
  end

  // A column starts only when its buffer has been drained
  assign walking = (state_r == WALK_RUN) && !i_stop && (col_count_r != COUNT_W'(WALK_COLUMNS));
  assign a0_fire = walking && (claimed_r || i_buf_free[buffer_r]) && (!group_valid_r || a1_issue);

  assign o_claim = a0_fire && !claimed_r;
  assign o_claim_buffer = buffer_r;
  assign o_claim_parity = geom_r.parity;
  assign o_claim_a = geom_r.a;
  assign o_claim_b = geom_r.b;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= WALK_IDLE;
      prime_second_r <= 1'b0;
      col_r          <= '0;
      col_count_r    <= '0;
      row_r          <= '0;
      left_r         <= '0;
      buffer_r       <= 1'b0;
      claimed_r      <= 1'b0;
    end else if (i_clear) begin
      state_r <= WALK_IDLE;
    end else if (i_init) begin
      state_r        <= WALK_PRIME;
      prime_second_r <= 1'b0;
      col_r          <= i_start_col - WALK_COL_W'(2);
      col_count_r    <= '0;
      row_r          <= '0;
      left_r         <= (CB_W + 1)'(i_first_left);
      buffer_r       <= 1'b0;
      claimed_r      <= 1'b0;
    end else begin
      if (advance) begin
        col_r <= col_r + 1'b1;
      end
      if (state_r == WALK_PRIME) begin
        prime_second_r <= 1'b1;
        if (prime_second_r) begin
          state_r <= WALK_RUN;
        end
      end
      if (a0_fire) begin
        row_r     <= col_end ? '0 : row_next;
        claimed_r <= !col_end;
        if (col_end && (col_r == LAST_COL)) begin
          left_r <= (CB_W + 1)'(i_ncb);
        end else begin
          left_r <= left_r - (CB_W + 1)'(positions);
        end
        if (col_end) begin
          buffer_r    <= !buffer_r;
          col_count_r <= col_count_r + 1'b1;
        end
      end
    end
  end

  // ISSUE
  assign take_count = (CB_W'(group_r.data_count) > i_left) ? LANE_COUNT_W'(i_left) :
      group_r.data_count;

  always_comb begin
    for (int unsigned k = 0; k < GROUP_LANES; k++) begin
      take[k] = group_r.data[k] && (CB_W'(group_r.rank[k]) < i_left);
    end
  end

  assign o_issue_count = group_r.sb_count;
  assign stored_ok = !i_sb_read || ((RING_PTR_W + 1)'(group_r.sb_count) <= i_sb_avail);
  assign a1_issue = group_valid_r && (state_r == WALK_RUN) && !i_stop &&
      (CB_W'(take_count) <= i_avail) && stored_ok && i_issue_ok;
  assign o_issue = a1_issue;
  assign o_consume = a1_issue;
  assign o_consume_count = take_count;
  assign o_sb_consume = a1_issue && i_sb_read && (group_r.sb_count != '0);
  assign o_sb_consume_count = group_r.sb_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_valid_r  <= 1'b0;
      issued_valid_r <= 1'b0;
    end else if (i_clear || i_init) begin
      group_valid_r  <= 1'b0;
      issued_valid_r <= 1'b0;
    end else begin
      if (a0_fire) begin
        group_valid_r <= 1'b1;
      end else if (a1_issue) begin
        group_valid_r <= 1'b0;
      end
      issued_valid_r <= a1_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (a0_fire) begin
      group_r <= group;
    end
    if (a1_issue) begin
      issued_r.group  <= group_r;
      issued_r.take   <= take;
      issued_r.ptr    <= i_read_ptr;
      issued_r.sb_ptr <= i_sb_read_ptr;
      issued_r.sb_end <= i_issue_end;
    end
  end

  // VALUES
  assign o_gather_ptr = issued_r.ptr;
  assign o_gather_rank = issued_r.group.rank;

  // Stored bytes cover the lanes below Ncb, which start at lane 0 of the group
  assign o_sb_gather_ptr = issued_r.sb_ptr;

  always_comb begin
    for (int unsigned k = 0; k < GROUP_LANES; k++) begin
      stored[k] = (i_sb_read && (LANE_COUNT_W'(k) < issued_r.group.sb_count)) ? i_sb_gather[k] :
          llr_t'(0);
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < GROUP_LANES; k++) begin
      combined[k] = combine(stored[k], issued_r.take[k] ? i_gather[k] : llr_t'(0));
      sb_value[k] = issued_r.group.null_pos[k] ? llr_t'(0) : combined[k];
      if (issued_r.group.filler[k]) begin
        set_value[k] = issued_r.group.parity ? FILLER_PAR : FILLER_SYS;
      end else if (issued_r.group.beyond[k]) begin
        set_value[k] = '0;
      end else begin
        set_value[k] = combined[k];
      end
    end
  end

  // Column buffer slot of every lane. A bank's slot t sits in sub-bank (bank + t) mod 4, so
  // the drain reads one slot of all four banks from four different RAMs. The systematic
  // region also spreads slots over both sets by bit 2 of t, so eight rows fit in one cycle.
  always_comb begin
    for (int unsigned k = 0; k < GROUP_LANES; k++) begin
      place_e place;
      logic [BANK_W-1:0] bank;
      logic [CB_SLOT_W-1:0] slot;
      logic [LANE_COUNT_W-1:0] row;
      logic second;
      logic set;
      logic [CB_ADDR_W-1:0] slot_addr;
      row = issued_r.group.parity ? LANE_COUNT_W'(k >> 1) : LANE_COUNT_W'(k);
      second = issued_r.group.parity && k[0];
      place = second ? issued_r.group.b.place : issued_r.group.a.place;
      bank = second ? issued_r.group.b.bank : issued_r.group.a.bank;
      slot = (second ? issued_r.group.b.slot : issued_r.group.a.slot) + CB_SLOT_W'(row);
      if (issued_r.group.parity) begin
        set = second;
        slot_addr = CB_ADDR_W'(slot);
      end else begin
        set = slot[2];
        slot_addr = CB_ADDR_W'({slot[CB_SLOT_W-1:3], slot[1:0]});
      end
      lane_wr[k]   = issued_valid_r && (row < issued_r.group.rows) && (place == PLACE_BANK);
      lane_ram[k]  = {set, BANK_W'(bank + slot[BANK_W-1:0])};
      lane_addr[k] = (issued_r.group.buffer ? BUFFER_BASE : '0) + slot_addr;
    end
  end

  always_comb begin
    cb_wr   = '0;
    cb_addr = '0;
    cb_data = '0;
    for (int unsigned m = 0; m < CB_RAMS; m++) begin
      for (int unsigned k = 0; k < GROUP_LANES; k++) begin
        if (lane_wr[k] && (lane_ram[k] == CB_RAM_IDX_W'(m))) begin
          cb_wr[m]   = 1'b1;
          cb_addr[m] = cb_addr[m] | lane_addr[k];
          cb_data[m] = cb_data[m] | set_value[k];
        end
      end
    end
  end

  // Tail rows form groups of one row
  assign tail_wr[0] = issued_valid_r && (issued_r.group.a.place == PLACE_TAIL);
  assign tail_wr[1] = issued_valid_r && issued_r.group.parity &&
      (issued_r.group.b.place == PLACE_TAIL);
  assign tail_idx[0] = {1'b0, issued_r.group.parity, issued_r.group.a.tail};
  assign tail_idx[1] = {2'b10, issued_r.group.b.tail};

  // WRITES
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_stop) begin
      cb_wr_r    <= '0;
      filled_r   <= 1'b0;
      tail_wr_r  <= '0;
      sb_valid_r <= 1'b0;
    end else begin
      cb_wr_r    <= cb_wr;
      filled_r   <= issued_valid_r && issued_r.group.col_end;
      tail_wr_r  <= tail_wr;
      sb_valid_r <= issued_valid_r && (issued_r.group.sb_count != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    cb_addr_r       <= cb_addr;
    cb_data_r       <= cb_data;
    filled_buffer_r <= issued_r.group.buffer;
    tail_idx_r      <= tail_idx;
    tail_value_r[0] <= set_value[0];
    tail_value_r[1] <= set_value[1];
    sb_count_r      <= issued_r.group.sb_count;
    sb_bytes_r      <= sb_value;
    sb_end_r        <= issued_r.sb_end;
  end

  assign o_cb_wr = cb_wr_r;
  assign o_cb_addr = cb_addr_r;
  assign o_cb_data = cb_data_r;
  assign o_filled = filled_r;
  assign o_filled_buffer = filled_buffer_r;
  assign o_tail_wr = tail_wr_r;
  assign o_tail_idx = tail_idx_r;
  assign o_tail_value = tail_value_r;
  assign o_sb_valid = sb_valid_r;
  assign o_sb_count = sb_count_r;
  assign o_sb_bytes = sb_bytes_r;
  assign o_sb_end = sb_end_r;

  assign o_finished = (state_r == WALK_RUN) && (col_count_r == COUNT_W'(WALK_COLUMNS)) &&
      !group_valid_r && !issued_valid_r && (cb_wr_r == '0) && !filled_r && (tail_wr_r == '0) &&
      !sb_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // One write per column-buffer RAM per cycle
  for (genvar m = 0; m < CB_RAMS; m++) begin : g_ram_check
    logic [GROUP_LANES-1:0] hits;
    for (genvar k = 0; k < GROUP_LANES; k++) begin : g_lane
      assign hits[k] = lane_wr[k] && (lane_ram[k] == CB_RAM_IDX_W'(m));
    end
    a_one_write_per_ram :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(hits));
  end

  a_group_advances :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(walking && (span == '0)));

  a_slot_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(a0_fire && (place_a.place == PLACE_BANK)) ||
      (32'(place_a.slot) + 32'(rows_taken) <= SLOTS_MAX));

  a_tail_single_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      a0_fire && ((place_a.place == PLACE_TAIL) ||
      (geom_r.parity && (place_b.place == PLACE_TAIL))) |-> (rows_taken == ROWS_W'(1)));
`endif

endmodule

// Bit-selection walk over the circular buffer, one column chunk per cycle.
module stn_enc_walk
  import stn_pkg::*;
  import stn_enc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_start,
    input logic i_run,  // low stops the walk at once
    input enc_geom_t i_geom,
    input logic [CB_W-1:0] i_ncb,
    input logic [E_W-1:0] i_e,
    input logic i_start_parity,
    input logic [COL_W-1:0] i_start_col,
    input logic [CB_W-1:0] i_start_pos,
    input logic [SUBBLOCK_COLS-1:0][PERM_W-1:0] i_perm,
    input logic i_room,  // the packer can take three chunks
    output logic o_busy,

    // CODED-BIT BUFFER READS
    output logic                    o_sp_rd,
    output logic [CODED_ADDR_W-1:0] o_sp_addr,
    output logic                    o_p2_rd,
    output logic [CODED_ADDR_W-1:0] o_p2_addr,

    // CHUNK TOWARD THE PACKER, IN THE CYCLE OF ITS READ
    output logic                 o_chunk_valid,
    output logic                 o_chunk_parity,
    output logic [CHUNK_POS-1:0] o_chunk_keep
);

  logic active_r;
  logic parity_r;  // in the parity half of the circular buffer
  logic [COL_W-1:0] col_r;
  logic [CHUNK_W-1:0] chunk_r;
  logic [CB_W-1:0] pos_r;  // circular-buffer position of the chunk's first bit
  logic [E_W:0] issued_r;  // non-null bits sent to the packer

  // CHUNK GEOMETRY
  logic [PERM_W-1:0] perm_col;
  logic [ROWS_W-1:0] first_row;
  logic [ROWS_W-1:0] rows_left;
  logic last_chunk;
  logic [CHUNK_ROW_W:0] chunk_rows;
  logic [CB_W-1:0] room_to_ncb;
  logic [CB_W-1:0] chunk_len;
  logic [CB_W:0] pos_next;
  logic [ROWS_W-1:0] null_rows;  // rows of this column that are nulls in streams 0 and 1
  logic [CHUNK_POS-1:0] keep;
  logic [CHUNK_COUNT_W-1:0] keep_count;
  logic issue;

  assign perm_col = i_perm[col_r];
  assign first_row = {chunk_r, CHUNK_ROW_W'(0)};
  assign rows_left = i_geom.rows - first_row;
  assign last_chunk = rows_left <= ROWS_W'(CHUNK_ROWS);
  assign chunk_rows = last_chunk ? (CHUNK_ROW_W + 1)'(rows_left) : (CHUNK_ROW_W + 1)'(CHUNK_ROWS);
  assign room_to_ncb = i_ncb - pos_r;
  assign chunk_len = parity_r ? CB_W'({chunk_rows, 1'b0}) : CB_W'(chunk_rows);
  assign pos_next = (CB_W + 1)'(pos_r) + (CB_W + 1)'(chunk_len);
  assign null_rows = i_geom.null_quotient + ROWS_W'(COL_W'(perm_col) < i_geom.null_remainder);

  // NULL AND RANGE MASK
  // Systematic chunks use slots 0 to 7. Parity chunks alternate parity-1 and parity-2,
  // row b in slots 2b and 2b + 1, as the circular buffer does.
  always_comb begin
    logic [ROWS_W-1:0] row;
    logic in_rows;
    logic null2;
    keep = '0;
    for (int unsigned b = 0; b < CHUNK_ROWS; b++) begin
      row = first_row + ROWS_W'(b);
      in_rows = (CHUNK_ROW_W + 1)'(b) < chunk_rows;
      null2 = (perm_col != PERM_W'(SUBBLOCK_COLS - 1)) ? (row == '0 &&
          (COL_W + 1)'(perm_col) + 1'b1 < (COL_W + 1)'(i_geom.dummies)) :
          (row == i_geom.rows - 1'b1 && i_geom.dummies != '0);
      if (parity_r) begin
        keep[2*b]   = in_rows && (row >= null_rows) && (CB_W'(2 * b) < room_to_ncb);
        keep[2*b+1] = in_rows && !null2 && (CB_W'(2 * b + 1) < room_to_ncb);
      end else begin
        keep[b] = in_rows && (row >= null_rows) && (CB_W'(b) < room_to_ncb);
      end
    end
  end

  always_comb begin
    keep_count = '0;
    for (int unsigned slot = 0; slot < CHUNK_POS; slot++) begin
      keep_count = keep_count + CHUNK_COUNT_W'(keep[slot]);
    end
  end

  // STEP
  assign issue = active_r && i_run && i_room;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else if (i_start) begin
      active_r <= 1'b1;
    end else if (!i_run || (issue && issued_r + (E_W + 1)'(keep_count) >= (E_W + 1)'(i_e))) begin
      active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      parity_r <= i_start_parity;
      col_r    <= i_start_col;
      chunk_r  <= '0;
      pos_r    <= i_start_pos;
      issued_r <= '0;
    end else if (issue) begin
      issued_r <= issued_r + (E_W + 1)'(keep_count);
      if (pos_next >= (CB_W + 1)'(i_ncb)) begin
        parity_r <= 1'b0;
        col_r    <= '0;
        chunk_r  <= '0;
        pos_r    <= '0;
      end else begin
        pos_r <= CB_W'(pos_next);
        if (last_chunk) begin
          chunk_r <= '0;
          col_r   <= col_r + 1'b1;
          if (col_r == COL_W'(SUBBLOCK_COLS - 1)) begin
            parity_r <= 1'b1;
          end
        end else begin
          chunk_r <= chunk_r + 1'b1;
        end
      end
    end
  end

  // READS
  assign o_busy = active_r;
  assign o_sp_rd = issue;
  assign o_sp_addr = {chunk_r, perm_col};
  assign o_p2_rd = issue && parity_r;
  assign o_p2_addr = {chunk_r, perm_col};
  assign o_chunk_valid = issue;
  assign o_chunk_parity = parity_r;
  assign o_chunk_keep = keep;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_position_in_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active_r |-> pos_r < i_ncb);

  a_row_in_column :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active_r |-> first_row < i_geom.rows);

  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !active_r);
`endif

endmodule

// AXI4-Lite subordinate front end of the register file.
module stn_csr_axil
  import stn_pkg::*;
#(
    parameter  int unsigned STRB_W = AXIL_DATA_W / 8,
    localparam int unsigned RESP_W = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-LITE
    input  logic                   i_axil_awvalid,
    output logic                   o_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_awaddr,
    input  logic                   i_axil_wvalid,
    output logic                   o_axil_wready,
    input  logic [AXIL_DATA_W-1:0] i_axil_wdata,
    input  logic [     STRB_W-1:0] i_axil_wstrb,
    output logic                   o_axil_bvalid,
    input  logic                   i_axil_bready,
    output logic [     RESP_W-1:0] o_axil_bresp,
    input  logic                   i_axil_arvalid,
    output logic                   o_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_araddr,
    output logic                   o_axil_rvalid,
    input  logic                   i_axil_rready,
    output logic [AXIL_DATA_W-1:0] o_axil_rdata,
    output logic [     RESP_W-1:0] o_axil_rresp,

    // REGISTER FILE
    output logic                   o_wr_valid,   // executed in the same cycle
    output logic [AXIL_ADDR_W-1:0] o_wr_addr,
    output logic [AXIL_DATA_W-1:0] o_wr_data,
    output logic [     STRB_W-1:0] o_wr_strb,
    input  logic                   i_wr_error,
    output logic                   o_rd_valid,
    output logic [AXIL_ADDR_W-1:0] o_rd_addr,
    input  logic                   i_rd_issue,
    input  logic                   i_rd_return,
    input  logic [AXIL_DATA_W-1:0] i_rd_data,
    input  logic                   i_rd_error
);

  localparam logic [RESP_W-1:0] RESP_OKAY = 2'b00;
  localparam logic [RESP_W-1:0] RESP_SLVERR = 2'b10;

  typedef enum logic [1:0] {
    READ_IDLE,
    READ_ADDR,
    READ_WAIT,
    READ_RESP
  } read_state_e;

  // WRITE CHANNEL
  logic                          aw_full_r;
  logic                          aw_full_nxt;
  logic        [AXIL_ADDR_W-1:0] aw_addr_r;
  logic                          w_full_r;
  logic                          w_full_nxt;
  logic        [AXIL_DATA_W-1:0] w_data_r;
  logic        [     STRB_W-1:0] w_strb_r;
  logic                          bvalid_r;
  logic                          bvalid_nxt;
  logic        [     RESP_W-1:0] bresp_r;
  logic                          aw_accept;
  logic                          w_accept;

  // READ CHANNEL
  read_state_e                   read_state_r;
  read_state_e                   read_state_nxt;
  logic        [AXIL_ADDR_W-1:0] ar_addr_r;
  logic        [AXIL_DATA_W-1:0] rdata_r;
  logic        [     RESP_W-1:0] rresp_r;
  logic                          ar_accept;

  // WRITE HANDSHAKES
  // Address and data are taken in either order, and a new write waits for the response
  assign o_axil_awready = i_rst_n && !aw_full_r && !bvalid_r;
  assign o_axil_wready = i_rst_n && !w_full_r && !bvalid_r;
  assign o_axil_bvalid = i_rst_n && bvalid_r;
  assign o_axil_bresp = bresp_r;

  assign aw_accept = i_axil_awvalid && o_axil_awready;
  assign w_accept = i_axil_wvalid && o_axil_wready;

  assign o_wr_valid = aw_full_r && w_full_r;
  assign o_wr_addr = aw_addr_r;
  assign o_wr_data = w_data_r;
  assign o_wr_strb = w_strb_r;

  always_comb begin
    aw_full_nxt = aw_full_r;
    w_full_nxt  = w_full_r;
    bvalid_nxt  = bvalid_r;

    if (aw_accept) begin
      aw_full_nxt = 1'b1;
    end
    if (w_accept) begin
      w_full_nxt = 1'b1;
    end

    if (o_wr_valid) begin
      aw_full_nxt = 1'b0;
      w_full_nxt  = 1'b0;
      bvalid_nxt  = 1'b1;
    end else if (bvalid_r && i_axil_bready) begin
      bvalid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_full_r <= 1'b0;
      w_full_r  <= 1'b0;
      bvalid_r  <= 1'b0;
      bresp_r   <= RESP_OKAY;
    end else begin
      aw_full_r <= aw_full_nxt;
      w_full_r  <= w_full_nxt;
      bvalid_r  <= bvalid_nxt;
      if (o_wr_valid) begin
        bresp_r <= i_wr_error ? RESP_SLVERR : RESP_OKAY;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_accept) begin
      aw_addr_r <= i_axil_awaddr;
    end
    if (w_accept) begin
      w_data_r <= i_axil_wdata;
      w_strb_r <= i_axil_wstrb;
    end
  end

  // READ HANDSHAKES
  assign o_axil_arready = i_rst_n && (read_state_r == READ_IDLE);
  assign o_axil_rvalid = i_rst_n && (read_state_r == READ_RESP);
  assign o_axil_rdata = rdata_r;
  assign o_axil_rresp = rresp_r;

  assign ar_accept = i_axil_arvalid && o_axil_arready;

  assign o_rd_valid = (read_state_r == READ_ADDR);
  assign o_rd_addr = ar_addr_r;

  always_comb begin
    read_state_nxt = read_state_r;
    unique case (read_state_r)
      READ_IDLE: begin
        if (ar_accept) begin
          read_state_nxt = READ_ADDR;
        end
      end
      READ_ADDR: begin
        if (i_rd_issue) begin
          read_state_nxt = READ_WAIT;
        end
      end
      READ_WAIT: begin
        if (i_rd_return) begin
          read_state_nxt = READ_RESP;
        end
      end
      READ_RESP: begin
        if (i_axil_rready) begin
          read_state_nxt = READ_IDLE;
        end
      end
      default: read_state_nxt = READ_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_state_r <= READ_IDLE;
      rresp_r      <= RESP_OKAY;
    end else begin
      read_state_r <= read_state_nxt;
      if (i_rd_return) begin
        rresp_r <= i_rd_error ? RESP_SLVERR : RESP_OKAY;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_accept) begin
      ar_addr_r <= i_axil_araddr;
    end
    if (i_rd_return) begin
      rdata_r <= i_rd_data;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |->
      !(o_axil_awready || o_axil_wready || o_axil_bvalid || o_axil_arready || o_axil_rvalid));

  // first cycle after a reset
  logic in_reset_r;

  always_ff @(posedge i_clk) begin
    in_reset_r <= !i_rst_n;
  end

  a_ready_after_reset :
  assert property (@(posedge i_clk) i_rst_n && in_reset_r |->
      o_axil_awready && o_axil_wready && o_axil_arready);

  a_bvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil_bvalid && !i_axil_bready |=> o_axil_bvalid && $stable(
      o_axil_bresp
  ));

  a_rvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil_rvalid && !i_axil_rready |=>
      o_axil_rvalid && $stable(
      o_axil_rdata
  ) && $stable(
      o_axil_rresp
  ));

  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_wr_valid && bvalid_r));

  a_issue_when_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_issue |-> o_rd_valid);

  a_return_when_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_return |-> read_state_r == READ_WAIT);
`endif

endmodule

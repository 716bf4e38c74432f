// Port rules of the block's AXI4 manager and AXI4-Lite subordinate.
module stn_tb_axi_checker
  import stn_pkg::*;
  import stn_tb_pkg::*;
(
  stn_tb_axi_if  axi,
  stn_tb_axil_if axil
);

  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_MODIFIABLE = 4'b0011;
  localparam int unsigned PAGE_BYTES = 4096;

  logic rst_n;
  logic rst_n_d;  // out of reset for a whole cycle

  assign rst_n = axi.rst_n;

  always_ff @(posedge axi.i_clk) begin
    rst_n_d <= rst_n;
  end

  // OUTSTANDING COUNTS
  logic w_first;  // the next W beat opens a burst
  int reads_open;
  int axil_aw_open;
  int axil_w_open;
  int axil_reads_open;

  always_ff @(posedge axi.i_clk) begin
    if (!rst_n) begin
      w_first <= 1'b1;
      reads_open <= 0;
      axil_aw_open <= 0;
      axil_w_open <= 0;
      axil_reads_open <= 0;
    end else begin
      if (axi.wvalid && axi.wready) w_first <= axi.wlast;
      reads_open <= reads_open + int'(axi.arvalid && axi.arready)
                    - int'(axi.rvalid && axi.rready && axi.rlast);
      axil_aw_open <= axil_aw_open + int'(axil.awvalid && axil.awready)
                      - int'(axil.bvalid && axil.bready);
      axil_w_open <= axil_w_open + int'(axil.wvalid && axil.wready)
                     - int'(axil.bvalid && axil.bready);
      axil_reads_open <= axil_reads_open + int'(axil.arvalid && axil.arready)
                         - int'(axil.rvalid && axil.rready);
    end
  end

  function automatic bit page_ok(logic [AXI_ADDR_W-1:0] addr, logic [AXI_LEN_W-1:0] len);
    return int'(addr[11:0]) + (int'(len) + 1) * AXI_STRB_W <= PAGE_BYTES;
  endfunction

  // One run of lanes on every beat. Within a burst only the first beat may start above
  // lane 0 and only the last may end below lane 7. The rule across bursts is below.
  function automatic bit strobe_ok(logic [AXI_STRB_W-1:0] strb, logic first, logic last);
    logic [AXI_STRB_W-1:0] low_run = strb >> $countones(~strb & (strb - 1'b1));
    if (strb == '0 || ((low_run + 1'b1) & low_run) != '0) return 1'b0;
    if (!first && !strb[0]) return 1'b0;
    if (!last && !strb[AXI_STRB_W-1]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int low_lane(logic [AXI_STRB_W-1:0] strb);
    for (int lane = 0; lane < AXI_STRB_W; lane++) if (strb[lane]) return lane;
    return 0;
  endfunction

  function automatic int high_lane(logic [AXI_STRB_W-1:0] strb);
    for (int lane = AXI_STRB_W - 1; lane >= 0; lane--) if (strb[lane]) return lane;
    return 0;
  endfunction

  function automatic void violation(string rule, string seen = "violated");
    stn_tb_report::fail(-1, rule, "holds", seen);
  endfunction

  // QUIET IN RESET
  a_reset_quiet :
  assert property (@(posedge axi.i_clk) !rst_n |-> !(axil.awready || axil.wready || axil.bvalid
      || axil.arready || axil.rvalid || axi.awvalid || axi.wvalid || axi.bready
      || axi.arvalid || axi.rready || axil.irq))
  else violation("reset: a READY, VALID or o_irq output is high");

  a_rready_high :
  assert property (@(posedge axi.i_clk) rst_n && rst_n_d |-> axi.rready)
  else violation("o_axi_rready low out of reset");

  // AXI4 ADDRESS CHANNELS
  a_aw_fields :
  assert property (@(posedge axi.i_clk) disable iff (!rst_n)
      axi.awvalid |-> axi.awlen < AXI_LEN_W'(BURST_BEATS_MAX) && axi.awsize == 3'd3
      && axi.awburst == BURST_INCR && axi.awcache == CACHE_MODIFIABLE && axi.awprot == 3'd0)
  else violation("AW len, size, burst, cache or prot", $sformatf("len=%0d size=%0d burst=%0d cache=%0h prot=%0d",
                 axi.awlen, axi.awsize, axi.awburst, axi.awcache, axi.awprot));

  a_ar_fields :
  assert property (@(posedge axi.i_clk) disable iff (!rst_n)
      axi.arvalid |-> axi.arlen < AXI_LEN_W'(BURST_BEATS_MAX) && axi.arsize == 3'd3
      && axi.arburst == BURST_INCR && axi.arcache == CACHE_MODIFIABLE && axi.arprot == 3'd0)
  else violation("AR len, size, burst, cache or prot", $sformatf("len=%0d size=%0d burst=%0d cache=%0h prot=%0d",
                 axi.arlen, axi.arsize, axi.arburst, axi.arcache, axi.arprot));

  a_aw_address :
  assert property (@(posedge axi.i_clk) disable iff (!rst_n)
      axi.awvalid |-> axi.awaddr[2:0] == 3'd0 && page_ok(axi.awaddr, axi.awlen))
  else violation("AW unaligned or crossing 4 KB", $sformatf("addr=%08h len=%0d", axi.awaddr, axi.awlen));

  a_ar_address :
  assert property (@(posedge axi.i_clk) disable iff (!rst_n)
      axi.arvalid |-> axi.araddr[2:0] == 3'd0 && page_ok(axi.araddr, axi.arlen))
  else violation("AR unaligned or crossing 4 KB", $sformatf("addr=%08h len=%0d", axi.araddr, axi.arlen));

  a_aw_id :
  assert property (@(posedge axi.i_clk) disable iff (!rst_n)
      axi.awvalid |-> axi.awid inside {AXI_ID_W'(STREAM_SB_WR), AXI_ID_W'(STREAM_DEC_WR),
                                       AXI_ID_W'(STREAM_ENC_WR)})
  else violation("AW ID is not a write stream", $sformatf("ID %0d", axi.awid));

  a_ar_id :
  assert property (@(posedge axi.i_clk) disable iff (!rst_n)
      axi.arvalid |-> axi.arid inside {AXI_ID_W'(STREAM_LLR_RD), AXI_ID_W'(STREAM_SB_RD),
                                       AXI_ID_W'(STREAM_ENC_RD)})
  else violation("AR ID is not a read stream", $sformatf("ID %0d", axi.arid));

  a_aw_stable :
  assert property (@(posedge axi.i_clk) disable iff (!rst_n)
      axi.awvalid && !axi.awready |=> axi.awvalid
      && $stable({axi.awid, axi.awaddr, axi.awlen, axi.awsize, axi.awburst, axi.awcache, axi.awprot}))
  else violation("AW dropped or changed before AWREADY");

  a_ar_stable :
  assert property (@(posedge axi.i_clk) disable iff (!rst_n)
      axi.arvalid && !axi.arready |=> axi.arvalid
      && $stable({axi.arid, axi.araddr, axi.arlen, axi.arsize, axi.arburst, axi.arcache, axi.arprot}))
  else violation("AR dropped or changed before ARREADY");

  a_reads_outstanding :
  assert property (@(posedge axi.i_clk) disable iff (!rst_n)
      reads_open <= READS_OUTSTANDING)
  else violation("more than eight read bursts outstanding");

  // AXI4 WRITE DATA
  a_w_stable :
  assert property (@(posedge axi.i_clk) disable iff (!rst_n)
      axi.wvalid && !axi.wready |=> axi.wvalid && $stable({axi.wdata, axi.wstrb, axi.wlast}))
  else violation("W dropped or changed before WREADY");

  a_w_strobe :
  assert property (@(posedge axi.i_clk) disable iff (!rst_n)
      axi.wvalid |-> strobe_ok(axi.wstrb, w_first, axi.wlast))
  else violation("WSTRB a partial run on an inner beat", $sformatf("WSTRB=%02h first=%0d WLAST=%0d",
                 axi.wstrb, w_first, axi.wlast));

  // WRITE COMMANDS
  // A command is one run of bytes of one ID, split into bursts. A burst that starts at the
  // byte after the last byte of the previous burst of its ID goes on with that command, so
  // the previous burst must have ended at lane 7. Two commands of one ID whose runs touch
  // inside a word would look like one. Soft-buffer walks do that at k0 when a job makes
  // several walks, so ID 2 is left to the memory model, which checks each of its beats
  // against the two runs of the job's soft buffer.
  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    int                    beats;
  } aw_entry_t;

  aw_entry_t              aw_pending[$];
  logic [AXI_STRB_W-1:0]  w_pending[$];
  logic [AXI_ADDR_W-1:0]  run_end[1<<AXI_ID_W];  // byte after the last strobed byte
  logic                   run_open[1<<AXI_ID_W];

  always @(posedge axi.i_clk) begin
    aw_entry_t             burst;
    logic [AXI_ADDR_W-1:0] start;
    if (!rst_n) begin
      aw_pending.delete();
      w_pending.delete();
      foreach (run_open[id]) run_open[id] = 1'b0;
      bursts_complete = 0;
    end else begin
      if (axi.awvalid && axi.awready) begin
        aw_pending.push_back('{id: axi.awid, addr: axi.awaddr, beats: int'(axi.awlen) + 1});
      end
      if (axi.wvalid && axi.wready) w_pending.push_back(axi.wstrb);
      while (aw_pending.size() != 0 && w_pending.size() >= aw_pending[0].beats) begin
        burst = aw_pending.pop_front();
        bursts_complete++;
        start = burst.addr + AXI_ADDR_W'(low_lane(w_pending[0]));
        for (int beat = 0; beat < burst.beats - 1; beat++) void'(w_pending.pop_front());
        if (run_open[burst.id] && start == run_end[burst.id] && start[2:0] != 3'd0
            && burst.id != AXI_ID_W'(STREAM_SB_WR)) begin
          violation("WSTRB of a command partial at a burst boundary", $sformatf(
                    "ID %0d burst at %08h goes on from byte %08h", burst.id, burst.addr,
                    run_end[burst.id]));
        end
        run_end[burst.id] = burst.addr + AXI_ADDR_W'(AXI_STRB_W * (burst.beats - 1)
                                                     + high_lane(w_pending.pop_front()) + 1);
        run_open[burst.id] = 1'b1;
      end
    end
  end

  // BACKPRESSURE
  // A stall starts when the side facing the block holds back a transfer: READY low under
  // the block's VALID, or VALID low on a channel that owes the block a transfer. R owes one
  // inside a burst, B once a burst's address and data are in, and AXI4-Lite AW and W once
  // the other half of the write is presented. The host's own AR delays are counted by the
  // host driver.
  localparam int BP_CHANNELS = 9;

  function automatic string bp_name(int channel);
    case (channel)
      0: return "bp_axi_aw";
      1: return "bp_axi_w";
      2: return "bp_axi_b";
      3: return "bp_axi_ar";
      4: return "bp_axi_r";
      5: return "bp_axil_aw";
      6: return "bp_axil_w";
      7: return "bp_axil_b";
      default: return "bp_axil_r";
    endcase
  endfunction

  int                     bursts_complete;  // write bursts with address and data in
  int                     b_taken;
  logic                   r_in_burst[1<<AXI_ID_W];
  int                     r_bursts_started;  // read bursts with some beats in, not all
  logic [BP_CHANNELS-1:0] stall;
  logic [BP_CHANNELS-1:0] stall_d;

  always_comb begin
    stall[0] = axi.awvalid && !axi.awready;
    stall[1] = axi.wvalid && !axi.wready;
    stall[2] = axi.bready && !axi.bvalid && bursts_complete > b_taken;
    stall[3] = axi.arvalid && !axi.arready;
    stall[4] = axi.rready && !axi.rvalid && r_bursts_started > 0;
    stall[5] = !axil.awvalid && axil_aw_open == 0 && (axil.wvalid || axil_w_open > 0);
    stall[6] = !axil.wvalid && axil_w_open == 0 && (axil.awvalid || axil_aw_open > 0);
    stall[7] = axil.bvalid && !axil.bready;
    stall[8] = axil.rvalid && !axil.rready;
  end

  always @(posedge axi.i_clk) begin
    if (!rst_n) begin
      stall_d <= '0;
      b_taken <= 0;
      r_bursts_started <= 0;
      foreach (r_in_burst[id]) r_in_burst[id] <= 1'b0;
    end else begin
      stall_d <= stall;
      for (int c = 0; c < BP_CHANNELS; c++) begin
        if (stall[c] && !stall_d[c]) stn_tb_cover::hit(bp_name(c));
      end
      if (axi.bvalid && axi.bready) b_taken <= b_taken + 1;
      if (axi.rvalid && axi.rready) begin
        r_in_burst[axi.rid] <= !axi.rlast;
        if (!axi.rlast && !r_in_burst[axi.rid]) r_bursts_started <= r_bursts_started + 1;
        if (axi.rlast && r_in_burst[axi.rid]) r_bursts_started <= r_bursts_started - 1;
      end
    end
  end

  // Transfers offered to the block in its first reset cycle, which it must not take
  always @(posedge axi.i_clk) begin
    if (!rst_n && rst_n_d) begin
      if (axil.awvalid || axil.wvalid || axil.arvalid) stn_tb_cover::hit("reset_axil_valid_held");
      if (axi.rvalid || axi.bvalid) stn_tb_cover::hit("reset_axi_response_held");
    end
  end

  // MEMORY MODEL RESPONSES
  a_b_stable :
  assert property (@(posedge axi.i_clk) disable iff (!rst_n)
      axi.bvalid && !axi.bready |=> axi.bvalid && $stable({axi.bid, axi.bresp}))
  else violation("memory model changed B before BREADY");

  a_r_stable :
  assert property (@(posedge axi.i_clk) disable iff (!rst_n)
      axi.rvalid && !axi.rready |=> axi.rvalid
      && $stable({axi.rid, axi.rdata, axi.rresp, axi.rlast}))
  else violation("memory model changed R before RREADY");

  // AXI4-LITE RESPONSES
  a_axil_b_stable :
  assert property (@(posedge axi.i_clk) disable iff (!rst_n)
      axil.bvalid && !axil.bready |=> axil.bvalid && $stable(axil.bresp))
  else violation("AXI4-Lite B dropped or changed before BREADY");

  a_axil_r_stable :
  assert property (@(posedge axi.i_clk) disable iff (!rst_n)
      axil.rvalid && !axil.rready |=> axil.rvalid && $stable({axil.rdata, axil.rresp}))
  else violation("AXI4-Lite R dropped or changed before RREADY");

  a_axil_resp :
  assert property (@(posedge axi.i_clk) disable iff (!rst_n)
      (axil.bvalid |-> axil.bresp inside {2'b00, 2'b10})
      and (axil.rvalid |-> axil.rresp inside {2'b00, 2'b10}))
  else violation("AXI4-Lite response neither OKAY nor SLVERR");

  a_axil_refused_read :
  assert property (@(posedge axi.i_clk) disable iff (!rst_n)
      axil.rvalid && axil.rresp == 2'b10 |-> axil.rdata == '0)
  else violation("refused AXI4-Lite read returns nonzero data");

  a_axil_b_after_aw_w :
  assert property (@(posedge axi.i_clk) disable iff (!rst_n)
      axil.bvalid |-> axil_aw_open > 0 && axil_w_open > 0)
  else violation("AXI4-Lite B before both AW and W");

  a_axil_one_write :
  assert property (@(posedge axi.i_clk) disable iff (!rst_n)
      axil_aw_open <= 1 && axil_w_open <= 1)
  else violation("AXI4-Lite write channel serves more than one access");

  a_axil_r_after_ar :
  assert property (@(posedge axi.i_clk) disable iff (!rst_n)
      (axil.rvalid |-> axil_reads_open > 0) and axil_reads_open <= 1)
  else violation("AXI4-Lite read channel serves more than one access or answers none");

endmodule

// Directed and random sequences of the stn_csr unit test.
package csr_test_pkg;
  import stn_pkg::*;
  import csr_tb_pkg::*;

  class csr_test;
    virtual csr_if vif;
    csr_model model;
    csr_axil_driver drv;
    csr_sched_stub stub;
    int unsigned resets;
    int unsigned section_passed;
    int unsigned section_failed;

    function new(virtual csr_if vif);
      this.vif = vif;
      model = new(vif);
      drv = new(vif);
      stub = new(vif, model);
      resets = 0;
    endfunction

    task start();
      fork
        stub.run();
        monitor();
      join_none
    endtask

    function void begin_section();
      section_passed = model.passed;
      section_failed = model.failed;
    endfunction

    function void end_section(string name);
      $display("%-24s %0d passed, %0d failed", name, model.passed - section_passed,
               model.failed - section_failed);
    endfunction

    // MONITOR
    task monitor();
      bit low;
      bit high;
      bit perm_equal;
      forever begin
        @(negedge vif.clk);
        #1;
        if (!vif.rst_n) begin
          model.check(!(vif.awready || vif.wready || vif.bvalid || vif.arready || vif.rvalid
                        || vif.desc_valid || vif.cmpl_ready || vif.irq),
                      "READY, VALID or o_irq high in reset");
        end else begin
          if (model.halted && !model.resume_pending && vif.cycle > model.halt_cycle) begin
            model.check(!vif.desc_valid, "descriptor offered while halted");
          end
          if (!model.write_in_flight && vif.cycle > model.write_end_cycle + 2) begin
            low  = model.irq_enable && model.irq_any(model.posted_min);
            high = model.irq_enable && model.irq_any(model.posted_max());
            if (low) model.check(vif.irq, "o_irq low with a posted interrupt job");
            if (!high) model.check(!vif.irq, "o_irq high with no posted interrupt job");
            perm_equal = 1;
            foreach (model.perm[i]) if (vif.perm[i] != model.perm[i]) perm_equal = 0;
            model.check(perm_equal, "o_perm differs from the PERM registers");
          end
        end
      end
    endtask

    // HOST ACCESSES
    task automatic host_write(input logic [11:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, output bit okay, output bit aborted);
      tb_target_e target;
      bit [4:0] posted_low;
      bit [4:0] posted_high;
      bit [4:0] new_index;
      bit must_okay;
      bit must_error;
      int slot;
      int word;
      int index;
      logic [1:0] resp;
      int unsigned aw_wait;

      target = tb_decode(addr);
      slot = int'(addr[9:6]);
      word = int'(addr[5:2]);
      index = int'(addr[6:2]);
      posted_low = model.posted_min;
      new_index = 0;
      must_okay = 0;
      must_error = 0;
      case (target)
        T_IRQ_ENABLE, T_RESUME: must_okay = 1;
        T_RING_PI: begin
          new_index = strb[0] ? data[4:0] : model.ring_pi;
          must_okay = model.ahead(new_index) <= 16
                   && model.ahead(new_index) >= model.ahead(model.ring_pi);
          must_error = !must_okay;
        end
        T_CQ_CI: new_index = strb[0] ? data[4:0] : model.cq_ci;
        T_PERM: ;
        T_DESC: begin
          must_okay  = model.slot_offset(slot) >= int'(model.ahead(model.ring_pi));
          must_error = !must_okay;
        end
        default: must_error = 1;
      endcase

      model.write_in_flight = 1;
      if (target == T_RING_PI && must_okay) begin
        model.ring_pi_pending_valid = 1;
        model.ring_pi_pending = new_index;
      end
      if (target == T_RESUME && strb[0] && data[0]) model.resume_pending = 1;
      if (target == T_CQ_CI) model.ci_write_pending = 1;
      drv.write(addr, data, strb, resp, aborted, aw_wait);
      model.write_in_flight = 0;
      model.write_end_cycle = vif.cycle;
      model.ring_pi_pending_valid = 0;
      model.resume_pending = 0;
      model.ci_write_pending = 0;
      okay = 0;
      if (aborted) begin
        if (target == T_DESC) model.desc_known[slot][word] = 0;
        return;
      end

      // Rules that depend on CQ_PI are decided only where its bounds agree
      posted_high = model.posted_max();
      case (target)
        T_CQ_CI: begin
          must_okay  = model.ahead(new_index) <= model.ahead(posted_low);
          must_error = model.ahead(new_index) > model.ahead(posted_high);
        end
        T_PERM: begin
          must_okay  = posted_low == model.ring_pi;
          must_error = model.ahead(posted_high) < model.ahead(model.ring_pi);
        end
        default: ;
      endcase
      if (must_okay) begin
        model.check(resp == OKAY, $sformatf("write %h data %h strb %b: OKAY expected, got %b",
                                            addr, data, strb, resp));
      end else if (must_error) begin
        model.check(resp == SLVERR, $sformatf("write %h data %h strb %b: SLVERR expected, got %b",
                                              addr, data, strb, resp));
      end else begin
        model.check(resp == OKAY || resp == SLVERR, $sformatf("write %h: response %b", addr, resp));
        model.unchecked++;
      end

      okay = (resp == OKAY);
      if (!okay) return;
      case (target)
        T_IRQ_ENABLE: if (strb[0]) model.irq_enable = data[0];
        T_RESUME: if (strb[0] && data[0]) model.halted = 0;
        T_RING_PI: model.ring_pi = new_index;
        T_CQ_CI: model.consume(new_index);
        T_PERM: begin
          if (strb[0]) model.perm[index] = data[4:0];
          model.learn_posted(model.ring_pi);
        end
        T_DESC: begin
          model.desc[slot][word] = merge_strobes(model.desc[slot][word], data, strb);
          if (strb == 4'hF) model.desc_known[slot][word] = 1;
        end
        default: ;
      endcase
    endtask

    task automatic wr(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
      bit okay;
      bit aborted;
      host_write(addr, data, strb, okay, aborted);
    endtask

    task automatic host_read(input logic [11:0] addr, output logic [31:0] data,
                             output bit aborted);
      tb_target_e target;
      bit [4:0] posted_low;
      bit [4:0] posted_high;
      bit [4:0] dispatched_before;
      bit halted_before;
      bit [4:0] halt_idx_before;
      bit [4:0] value;
      bit low;
      bit high;
      int slot;
      int word;
      logic [1:0] resp;
      int unsigned ar_wait;

      target = tb_decode(addr);
      slot = int'(addr[9:6]);
      word = int'(addr[5:2]);
      posted_low = model.posted_min;
      dispatched_before = model.dispatched;
      halted_before = model.halted;
      halt_idx_before = model.halt_idx;
      drv.read(addr, data, resp, aborted, ar_wait);
      if (aborted) return;
      posted_high = model.posted_max();
      value = data[4:0];

      if (target == T_NONE) begin
        model.check(resp == SLVERR && data == 0, $sformatf(
                    "read of unmapped %h: got %b %h", addr, resp, data));
        return;
      end
      model.check(resp == OKAY, $sformatf("read %h: OKAY expected, got %b", addr, resp));
      case (target)
        T_ID: model.check(data == ID_VALUE, $sformatf("ID %h", data));
        T_VERSION: model.check(data == VERSION_VALUE, $sformatf("VERSION %h", data));
        T_STATUS: begin
          model.check(data[31:2] == 0, $sformatf("STATUS reserved bits %h", data));
          if (posted_low == model.ring_pi) model.check(!data[0], "STATUS busy with all posted");
          if (model.ahead(posted_high) < model.ahead(model.ring_pi)) begin
            model.check(data[0], "STATUS not busy with a job unposted");
          end
          model.check(data[1] == halted_before || data[1] == model.halted, "STATUS halted");
        end
        T_IRQ_ENABLE: model.check(data == 32'(model.irq_enable), $sformatf("IRQ_ENABLE %h", data));
        T_IRQ_STATUS: begin
          low  = model.irq_any(posted_low);
          high = model.irq_any(posted_high);
          model.check(data[31:1] == 0 && (!low || data[0]) && (high || !data[0]),
                      $sformatf("IRQ_STATUS %h", data));
        end
        T_RING_PI: model.check(data == 32'(model.ring_pi), $sformatf("RING_PI %h", data));
        T_CQ_CI: model.check(data == 32'(model.cq_ci), $sformatf("CQ_CI %h", data));
        T_DISPATCH_IDX: begin
          model.check(data[31:5] == 0 && model.ahead(value) >= model.ahead(dispatched_before)
                      && model.ahead(value) <= model.ahead(model.dispatched), $sformatf(
                      "DISPATCH_IDX %h outside %0d..%0d", data, dispatched_before,
                      model.dispatched));
        end
        T_CQ_PI: begin
          model.check(data[31:5] == 0 && model.ahead(value) >= model.ahead(posted_low)
                      && model.ahead(value) <= model.ahead(posted_high), $sformatf(
                      "CQ_PI %h outside %0d..%0d", data, posted_low, posted_high));
          model.learn_posted(value);
        end
        T_HALT: begin
          model.check({data[31:13], data[7:1]} == 0, $sformatf("HALT reserved bits %h", data));
          model.check(data[0] == halted_before || data[0] == model.halted, "HALT bit 0");
          if (data[0]) begin
            model.check(data[12:8] == (halted_before ? halt_idx_before : model.halt_idx),
                        $sformatf("HALT index %0d, expected %0d (halted before %0d, ci %0d)",
                                  data[12:8], halted_before ? halt_idx_before : model.halt_idx,
                                  halted_before, model.cq_ci));
          end
        end
        T_RESUME: model.check(data == 0, "RESUME reads as zero");
        T_PERM: begin
          model.check(data == 32'(model.perm[addr[6:2]]), $sformatf(
                      "PERM[%0d] %h expected %h", addr[6:2], data, model.perm[addr[6:2]]));
        end
        T_DESC: begin
          if (model.desc_known[slot][word]) begin
            model.check(data == model.desc[slot][word], $sformatf(
                        "DESC[%0d][%0d] %h expected %h", slot, word, data, model.desc[slot][word]));
          end else begin
            model.unchecked++;
          end
        end
        T_CMPL: begin
          if (word >= CMPL_USED_WORDS) begin
            model.check(data == 0, $sformatf("CMPL[%0d][%0d] reserved %h", slot, word, data));
          end else if (model.slot_offset(slot) < int'(model.ahead(posted_low))) begin
            model.check(data == model.cmpl_word[slot][word], $sformatf(
                        "CMPL[%0d][%0d] %h expected %h", slot, word, data,
                        model.cmpl_word[slot][word]));
          end else begin
            model.unchecked++;
          end
        end
        default: ;
      endcase
    endtask

    task automatic rd(logic [11:0] addr);
      logic [31:0] data;
      bit aborted;
      host_read(addr, data, aborted);
    endtask

    // JOB HELPERS
    task automatic write_desc_slot(int slot, bit irq);
      logic [31:0] value;
      for (int w = 0; w < WORDS; w++) begin
        value = $urandom;
        if (w == 0) value[1] = irq;
        if (w == 7 || w > 12) begin
          wr(desc_addr(slot, w), value, 4'($urandom_range(15, 0)));
        end else begin
          wr(desc_addr(slot, w), value);
        end
      end
    endtask

    // irq_bits gives the interrupt bit of each job, or is empty for random bits
    task automatic submit(int count, bit irq_bits[$] = {});
      bit [4:0] base;
      base = model.ring_pi;
      for (int j = 0; j < count; j++) begin
        write_desc_slot((int'(base) + j) % SLOTS, irq_bits.size() > j ? irq_bits[j] : 1'($urandom));
      end
      wr(A_RING_PI, 32'(base + 5'(count)));
    endtask

    task automatic wait_dispatched(bit [4:0] target);
      int unsigned cycles;
      cycles = 0;
      while (model.dispatched != target && cycles < 4000) begin
        @(negedge vif.clk);
        cycles++;
      end
      model.check(model.dispatched == target, $sformatf("dispatch reached %0d, expected %0d",
                                                        model.dispatched, target));
    endtask

    task automatic wait_posted(bit [4:0] target);
      int unsigned reads;
      reads = 0;
      while (model.posted_min != target && reads < 400) begin
        rd(A_CQ_PI);
        reads++;
      end
      model.check(model.posted_min == target, $sformatf("CQ_PI reached %0d, expected %0d",
                                                        model.posted_min, target));
    endtask

    task automatic read_completion(int slot);
      for (int w = 0; w < CMPL_USED_WORDS; w++) rd(cmpl_addr(slot, w));
      rd(cmpl_addr(slot, $urandom_range(WORDS - 1, CMPL_USED_WORDS)));
    endtask

    task automatic consume_all();
      bit [4:0] upto;
      upto = model.posted_min;
      for (int n = 0; n < int'(model.ahead(upto)); n++) begin
        read_completion((int'(model.cq_ci) + n) % SLOTS);
      end
      wr(A_CQ_CI, 32'(upto));
    endtask

    task automatic release_reports(bit reverse, int unsigned percent);
      stub.reverse_order = reverse;
      stub.report_pct = percent;
      stub.hold_reports = 0;
    endtask

    task automatic check_irq(bit expected, string what);
      repeat (3) @(negedge vif.clk);
      #1;
      model.check(vif.irq == expected, $sformatf("o_irq %0d expected %0d: %s", vif.irq,
                                                 expected, what));
    endtask

    task automatic read_registers();
      rd(A_ID);
      rd(A_VERSION);
      rd(A_STATUS);
      rd(A_IRQ_ENABLE);
      rd(A_IRQ_STATUS);
      rd(A_RING_PI);
      rd(A_DISPATCH_IDX);
      rd(A_CQ_PI);
      rd(A_CQ_CI);
      rd(A_HALT);
      rd(A_RESUME);
    endtask

    // Asserts the reset for a number of cycles and returns in the falling edge that ends it
    task automatic apply_reset(int cycles);
      @(negedge vif.clk);
      vif.rst_n = 0;
      model.reset();
      resets++;
      repeat (cycles) @(negedge vif.clk);
      vif.rst_n = 1;
    endtask

    // A write and a read presented in the first cycle after reset, the read of the same
    // register, so it must also see the write
    task automatic first_cycle_access(logic [11:0] addr, logic [31:0] value);
      logic [1:0] write_resp;
      logic [1:0] read_resp;
      logic [31:0] data;
      bit write_aborted;
      bit read_aborted;
      int unsigned aw_wait;
      int unsigned ar_wait;
      drv.set_delays(0, 0, 0, 0, 0);
      model.write_in_flight = 1;
      fork
        drv.write(addr, value, 4'hF, write_resp, write_aborted, aw_wait, 1);
        drv.read(addr, data, read_resp, read_aborted, ar_wait, 1);
      join
      model.write_in_flight = 0;
      model.write_end_cycle = vif.cycle;
      drv.clear_delays();
      model.check(!write_aborted && aw_wait == 0 && write_resp == OKAY,
                  "write in the first cycle after reset accepted at once");
      model.check(!read_aborted && ar_wait == 0 && read_resp == OKAY && data == value,
                  $sformatf("read in the first cycle after reset: %h expected %h", data, value));
    endtask

    // DIRECTED TESTS
    task automatic test_first_cycle();
      begin_section();
      apply_reset(5);
      first_cycle_access(A_IRQ_ENABLE, 32'h1);
      model.irq_enable = 1;
      wr(A_IRQ_ENABLE, 32'h0);
      end_section("first cycle after reset");
    endtask

    task automatic test_reset_values();
      begin_section();
      read_registers();
      for (int i = 0; i < 32; i++) rd(A_PERM + 12'(4 * i));
      foreach (LTE_PERM[i]) model.check(vif.perm[i] == 5'(LTE_PERM[i]), "o_perm after reset");
      end_section("reset values");
    endtask

    task automatic test_errors();
      logic [11:0] unmapped[8] = '{12'h02C, 12'h030, 12'h07C, 12'h100, 12'h3FC, 12'hC00,
                                   12'hE40, 12'hFFC};
      logic [11:0] read_only[7] = '{A_ID, A_VERSION, A_STATUS, A_IRQ_STATUS, A_DISPATCH_IDX,
                                    A_CQ_PI, A_HALT};
      bit [4:0] ci;
      begin_section();
      foreach (read_only[i]) begin
        wr(read_only[i], $urandom);
        rd(read_only[i]);
      end
      foreach (unmapped[i]) begin
        wr(unmapped[i], $urandom);
        rd(unmapped[i]);
      end
      for (int i = 0; i < 4; i++) wr(cmpl_addr($urandom_range(15, 0), $urandom_range(15, 0)),
                                     $urandom);
      rd(A_ID | 12'h3);
      rd(A_VERSION | 12'h1);

      stub.hold_reports = 1;
      stub.ready_pct = 100;
      ci = model.cq_ci;
      wr(A_RING_PI, 32'(ci + 5'd17));
      wr(A_RING_PI, 32'(ci - 5'd1));
      submit(3);
      wr(A_RING_PI, 32'(ci + 5'd2));
      wr(desc_addr(slot_of(ci), 0), $urandom);
      wr(desc_addr(slot_of(ci + 5'd2), 12), $urandom);
      rd(desc_addr(slot_of(ci), 0));
      rd(desc_addr(slot_of(ci + 5'd2), 12));
      wr(desc_addr(slot_of(ci + 5'd3), 4), $urandom);
      rd(desc_addr(slot_of(ci + 5'd3), 4));
      wait_dispatched(ci + 5'd3);
      wr(A_CQ_CI, 32'(ci + 5'd1));
      wr(A_CQ_CI, 32'(ci - 5'd1));
      wr(A_PERM + 12'd20, 32'h7);
      rd(A_PERM + 12'd20);
      rd(A_STATUS);

      release_reports(0, 40);
      wait_posted(ci + 5'd3);
      rd(A_STATUS);
      wr(A_PERM + 12'd20, 32'h7);
      rd(A_PERM + 12'd20);
      wr(A_PERM + 12'd20, 32'(LTE_PERM[5]));
      consume_all();
      end_section("SLVERR and ownership");
    endtask

    task automatic test_strobes();
      int slot;
      begin_section();
      slot = int'(model.ring_pi) % SLOTS;
      wr(desc_addr(slot, 13), 32'hFFFF_FFFF);
      wr(desc_addr(slot, 13), 32'h1234_5678, 4'b0101);
      rd(desc_addr(slot, 13));
      wr(desc_addr(slot, 13), 32'h0, 4'b0000);
      rd(desc_addr(slot, 13));
      for (int i = 0; i < 8; i++) begin
        wr(desc_addr(slot, 14), $urandom, 4'($urandom_range(15, 0)));
        rd(desc_addr(slot, 14));
      end
      wr(A_IRQ_ENABLE, 32'h1, 4'b1110);
      rd(A_IRQ_ENABLE);
      wr(A_IRQ_ENABLE, 32'h1, 4'b0001);
      rd(A_IRQ_ENABLE);
      wr(A_IRQ_ENABLE, 32'h0, 4'b0000);
      rd(A_IRQ_ENABLE);
      wr(A_IRQ_ENABLE, 32'h0, 4'b0001);
      wr(A_RING_PI, 32'(model.ring_pi + 5'd2), 4'b0000);
      rd(A_RING_PI);
      wr(A_CQ_CI, 32'(model.cq_ci + 5'd5), 4'b1110);
      rd(A_CQ_CI);
      wr(A_PERM + 12'd28, 32'h3, 4'b1110);
      rd(A_PERM + 12'd28);
      wr(A_PERM + 12'd28, 32'h3, 4'b0001);
      rd(A_PERM + 12'd28);
      wr(A_PERM + 12'd28, 32'(LTE_PERM[7]));
      wr(A_RESUME, 32'h1, 4'b0010);
      rd(A_HALT);
      end_section("write strobes");
    endtask

    task automatic test_out_of_order();
      bit [4:0] target;
      int unsigned back_to_back;
      int slot;
      logic [31:0] data;
      logic [1:0] resp;
      bit aborted;
      int unsigned ar_wait;
      begin_section();
      stub.hold_reports = 1;
      stub.ready_pct = 100;
      submit(16);
      target = model.ring_pi;
      wr(A_RING_PI, 32'(target + 5'd1));
      wait_dispatched(target);
      back_to_back = stub.back_to_back;
      release_reports(1, 100);
      for (int i = 0; i < 4; i++) rd(A_CQ_PI);
      wait_posted(target);
      model.check(stub.back_to_back >= back_to_back + 15, "reports on consecutive cycles");
      consume_all();

      stub.hold_reports = 1;
      submit(16);
      target = model.ring_pi;
      wait_dispatched(target);
      release_reports(0, 25);
      wait_posted(target);
      consume_all();

      // A completion read that meets the report of its slot, the value is free
      stub.hold_reports = 1;
      submit(1);
      wait_dispatched(model.ring_pi);
      slot = slot_of(model.ring_pi - 5'd1);
      drv.set_delays(0, 0, 0, 0, 0);
      @(negedge vif.clk);
      fork
        drv.read(cmpl_addr(slot, CMPL_TAG), data, resp, aborted, ar_wait, 1);
        begin
          #2;
          stub.forced.push_back('{slot: slot, halt: 0});
        end
      join
      drv.clear_delays();
      model.check(!aborted && resp == OKAY, "completion read in the cycle of its report");
      wait_posted(model.ring_pi);
      consume_all();
      end_section("out-of-order reports");
    endtask

    task automatic test_interrupts();
      bit [4:0] ci;
      begin_section();
      stub.hold_reports = 1;
      stub.ready_pct = 100;
      ci = model.cq_ci;
      wr(A_IRQ_ENABLE, 32'h0);
      submit(6, '{0, 1, 0, 0, 1, 0});
      wait_dispatched(ci + 5'd6);
      release_reports(0, 50);
      wait_posted(ci + 5'd6);
      check_irq(0, "interrupt disabled");
      rd(A_IRQ_STATUS);
      wr(A_IRQ_ENABLE, 32'h1);
      check_irq(1, "interrupt enabled with two jobs pending");
      wr(A_CQ_CI, 32'(ci + 5'd1));
      check_irq(1, "first job consumed");
      wr(A_CQ_CI, 32'(ci + 5'd2));
      check_irq(1, "second job consumed, fifth pending");
      rd(A_IRQ_STATUS);
      wr(A_CQ_CI, 32'(ci + 5'd5));
      check_irq(0, "fifth job consumed");
      rd(A_IRQ_STATUS);
      wr(A_CQ_CI, 32'(ci + 5'd6));

      stub.hold_reports = 1;
      submit(3, '{0, 0, 1});
      wait_dispatched(ci + 5'd9);
      check_irq(0, "jobs not reported");
      stub.forced.push_back('{slot: slot_of(ci + 5'd8), halt: 0});
      repeat (4) @(negedge vif.clk);
      rd(A_CQ_PI);
      check_irq(0, "interrupt job reported, not posted");
      rd(A_IRQ_STATUS);
      release_reports(0, 100);
      wait_posted(ci + 5'd9);
      check_irq(1, "interrupt job posted");
      wr(A_IRQ_ENABLE, 32'h0);
      check_irq(0, "disabled while pending");
      wr(A_IRQ_ENABLE, 32'h1);
      check_irq(1, "enabled again");
      consume_all();
      check_irq(0, "all consumed");
      wr(A_IRQ_ENABLE, 32'h0);
      end_section("interrupt");
    endtask

    task automatic test_halt();
      bit [4:0] ci;
      begin_section();
      stub.hold_reports = 1;
      stub.ready_pct = 100;
      stub.accept_budget = 3;
      ci = model.cq_ci;
      submit(6);
      wait_dispatched(ci + 5'd3);
      stub.forced.push_back('{slot: slot_of(ci + 5'd1), halt: 1});
      repeat (3) @(negedge vif.clk);
      model.check(model.halted && model.halt_idx == ci + 5'd1, "halting report delivered");
      stub.accept_budget = -1;
      repeat (60) @(negedge vif.clk);
      model.check(model.dispatched == ci + 5'd3, "no dispatch while halted");
      rd(A_HALT);
      rd(A_STATUS);
      rd(A_DISPATCH_IDX);

      // Jobs dispatched before the halt report without a halt, and HALT keeps its job
      stub.forced.push_back('{slot: slot_of(ci + 5'd2), halt: 0});
      repeat (3) @(negedge vif.clk);
      rd(A_HALT);
      stub.forced.push_back('{slot: slot_of(ci), halt: 0});
      repeat (3) @(negedge vif.clk);
      model.check(model.halted && model.halt_idx == ci + 5'd1, "halting job kept");
      rd(A_HALT);
      rd(A_CQ_PI);
      wr(A_RESUME, 32'h0);
      rd(A_HALT);
      wr(A_RESUME, 32'h1);
      rd(A_HALT);
      wait_dispatched(ci + 5'd6);
      wr(A_RESUME, 32'h1);
      rd(A_HALT);
      rd(A_STATUS);
      release_reports(0, 50);
      wait_posted(ci + 5'd6);
      consume_all();
      end_section("halt and resume");
    endtask

    task automatic test_write_read_order();
      logic [1:0] write_resp;
      logic [1:0] read_resp;
      logic [31:0] data;
      logic [31:0] value;
      bit write_aborted;
      bit read_aborted;
      int unsigned aw_wait;
      int unsigned ar_wait;
      int slot;
      begin_section();
      slot = int'(model.ring_pi) % SLOTS;

      // AW, W and AR in one cycle
      drv.set_delays(0, 0, 0, 0, 0);
      for (int i = 0; i < 4; i++) begin
        value = (i % 2 == 0) ? 32'(!model.irq_enable) : $urandom;
        @(negedge vif.clk);
        model.write_in_flight = 1;
        fork
          drv.write((i % 2 == 0) ? A_IRQ_ENABLE : desc_addr(slot, 15), value, 4'hF, write_resp,
                    write_aborted, aw_wait, 1);
          drv.read((i % 2 == 0) ? A_IRQ_ENABLE : desc_addr(slot, 15), data, read_resp,
                   read_aborted, ar_wait, 1);
        join
        model.write_in_flight = 0;
        model.write_end_cycle = vif.cycle;
        model.check(write_resp == OKAY && read_resp == OKAY && data == value, $sformatf(
                    "read with a write in the same cycle: %h expected %h", data, value));
        if (i % 2 == 0) begin
          model.irq_enable = value[0];
        end else begin
          model.desc[slot][15] = value;
          model.desc_known[slot][15] = 1;
        end
      end

      // AW first, then W and AR in one cycle
      drv.set_delays(0, 2, 0, 0, 0);
      value = 32'($urandom_range(31, 0));
      @(negedge vif.clk);
      model.write_in_flight = 1;
      fork
        drv.write(A_PERM + 12'd36, value, 4'hF, write_resp, write_aborted, aw_wait, 1);
        begin
          repeat (2) @(negedge vif.clk);
          drv.read(A_PERM + 12'd36, data, read_resp, read_aborted, ar_wait, 1);
        end
      join
      model.write_in_flight = 0;
      model.write_end_cycle = vif.cycle;
      drv.clear_delays();
      model.check(write_resp == OKAY && data == value, $sformatf(
                  "read with the write data in the same cycle: %h expected %h", data, value));
      model.perm[9] = value[4:0];
      wr(A_PERM + 12'd36, 32'(LTE_PERM[9]));
      wr(A_IRQ_ENABLE, 32'h0);
      end_section("write before read");
    endtask

    task automatic test_reset_mid_traffic();
      bit okay;
      bit write_aborted;
      bit read_aborted;
      logic [31:0] data;
      int kept_slot;
      begin_section();
      stub.hold_reports = 1;
      stub.ready_pct = 100;
      wr(A_IRQ_ENABLE, 32'h1);
      submit(10, '{1, 1, 1, 1, 1, 1, 1, 1, 1, 1});
      kept_slot = (int'(model.ring_pi) + 2) % SLOTS;
      write_desc_slot(kept_slot, 0);
      wait_dispatched(model.cq_ci + 5'd10);
      stub.forced.push_back('{slot: int'(model.cq_ci) % SLOTS, halt: 1});
      stub.forced.push_back('{slot: (int'(model.cq_ci) + 1) % SLOTS, halt: 0});
      wait_posted(model.cq_ci + 5'd2);
      check_irq(1, "before the reset");
      rd(A_HALT);

      // The write waits for its data and the read for its response when the reset comes
      drv.set_delays(0, 30, 0, 0, 30);
      fork
        host_write(desc_addr((int'(model.ring_pi) + 1) % SLOTS, 3), $urandom, 4'hF, okay,
                   write_aborted);
        host_read(A_RING_PI, data, read_aborted);
        begin
          repeat (6) @(negedge vif.clk);
          apply_reset(4);
          first_cycle_access(A_IRQ_ENABLE, 32'h1);
          model.irq_enable = 1;
        end
      join
      model.check(write_aborted && read_aborted, "accesses in flight ended by the reset");

      read_registers();
      rd(A_PERM + 12'd36);
      for (int w = 0; w < WORDS; w++) rd(desc_addr(kept_slot, w));
      repeat (30) @(negedge vif.clk);
      model.check(model.dispatched == 0 && stub.inflight.size() == 0,
                  "nothing dispatched after the reset");
      check_irq(0, "after the reset");

      stub.hold_reports = 0;
      stub.report_pct = 40;
      submit(4);
      wait_dispatched(5'd4);
      wait_posted(5'd4);
      check_irq(model.irq_any(5'd4), "jobs after the reset");
      consume_all();
      wr(A_IRQ_ENABLE, 32'h0);
      end_section("reset in mid-traffic");
    endtask

    // RANDOM TRAFFIC
    task automatic randomize_knobs();
      stub.ready_pct = $urandom_range(100, 10);
      stub.report_pct = $urandom_range(60, 5);
      stub.halt_pct = $urandom_range(8, 0);
      stub.hold_reports = ($urandom_range(9, 0) == 0);
      stub.reverse_order = ($urandom_range(3, 0) == 0);
      drv.max_delay = $urandom_range(4, 0);
    endtask

    task automatic random_fill();
      int free_slots;
      int count;
      bit [4:0] base;
      free_slots = 16 - int'(model.ahead(model.ring_pi));
      if (free_slots == 0) return;
      count = $urandom_range(free_slots < 4 ? free_slots : 4, 1);
      base = model.ring_pi;
      for (int j = 0; j < count; j++) write_desc_slot((int'(base) + j) % SLOTS, 1'($urandom));
      wr(A_RING_PI, 32'(base + 5'(count)));
    endtask

    task automatic random_consume();
      int available;
      int choice;
      int count;
      rd(A_CQ_PI);
      available = int'(model.ahead(model.posted_min));
      choice = $urandom_range(99, 0);
      if (choice < 80 && available > 0) begin
        count = $urandom_range(available, 1);
        for (int i = 0; i < 2; i++) begin
          rd(cmpl_addr((int'(model.cq_ci) + $urandom_range(count - 1, 0)) % SLOTS,
                       $urandom_range(15, 0)));
        end
        wr(A_CQ_CI, 32'(model.cq_ci + 5'(count)));
      end else if (choice < 90) begin
        wr(A_CQ_CI, 32'(5'(model.cq_ci + 5'(available) + 5'($urandom_range(16, 1)))));
      end else begin
        wr(A_CQ_CI, 32'(model.cq_ci - 5'($urandom_range(15, 1))));
      end
    endtask

    task automatic random_read();
      logic [11:0] addr;
      int choice;
      choice = $urandom_range(5, 0);
      case (choice)
        0: addr = 12'($urandom_range(12'h03F, 0));
        1: addr = A_PERM + 12'($urandom_range(127, 0));
        2: addr = A_DESC + 12'($urandom_range(1023, 0));
        3: addr = A_CMPL + 12'($urandom_range(1023, 0));
        4: addr = 12'($urandom_range(12'hFFF, 12'hC00));
        default: addr = 12'($urandom);
      endcase
      rd(addr);
    endtask

    // Any address except the two ring indices, which have operations of their own
    task automatic random_write();
      logic [11:0] addr;
      do begin
        addr = 12'($urandom);
        if ($urandom_range(1, 0) == 0) addr = 12'($urandom_range(12'h0FF, 0));
      end while (tb_decode(addr) == T_RING_PI || tb_decode(addr) == T_CQ_CI);
      wr(addr, $urandom, 4'($urandom_range(15, 0)));
    endtask

    task automatic test_random(int ops);
      int choice;
      int reset_ops[2];
      begin_section();
      reset_ops = '{ops / 3, 2 * ops / 3};
      for (int op = 0; op < ops; op++) begin
        while (!vif.rst_n) @(negedge vif.clk);
        if (op % 150 == 0) randomize_knobs();
        if (op == reset_ops[0] || op == reset_ops[1]) begin
          fork
            begin
              repeat ($urandom_range(40, 1)) @(negedge vif.clk);
              apply_reset($urandom_range(4, 1));
            end
          join_none
        end
        choice = $urandom_range(99, 0);
        if (choice < 25) begin
          random_fill();
        end else if (choice < 30) begin
          wr(A_RING_PI, 32'(model.cq_ci + 5'($urandom_range(31, 17))));
        end else if (choice < 42) begin
          rd(A_CQ_PI);
        end else if (choice < 54) begin
          rd(cmpl_addr($urandom_range(15, 0), $urandom_range(15, 0)));
        end else if (choice < 66) begin
          random_consume();
        end else if (choice < 70) begin
          wr(A_IRQ_ENABLE, 32'($urandom_range(1, 0)), 4'($urandom_range(15, 0)));
        end else if (choice < 74) begin
          wr(A_PERM + 12'(4 * $urandom_range(31, 0)), 32'($urandom), 4'($urandom_range(15, 0)));
        end else if (choice < 82) begin
          rd(A_HALT);
          if (model.halted && $urandom_range(4, 0) != 0) wr(A_RESUME, 32'h1);
        end else if (choice < 92) begin
          random_read();
        end else begin
          random_write();
        end
      end
      drain();
      end_section("random traffic");
    endtask

    task automatic drain();
      stub.hold_reports = 0;
      stub.report_pct = 100;
      stub.halt_pct = 0;
      stub.ready_pct = 100;
      stub.accept_budget = -1;
      drv.max_delay = 3;
      for (int tries = 0; tries < 50; tries++) begin
        if (model.halted) wr(A_RESUME, 32'h1);
        repeat (20) @(negedge vif.clk);
        if (model.dispatched == model.ring_pi && stub.inflight.size() == 0) break;
      end
      model.check(model.dispatched == model.ring_pi, "every submitted job dispatched");
      wait_posted(model.ring_pi);
      consume_all();
    endtask

    // Reports one job twice, which the exactly-once assertion must stop
    task automatic test_double_report();
      stub.double_report = 1;
      stub.ready_pct = 100;
      stub.report_pct = 100;
      submit(2);
      repeat (300) @(negedge vif.clk);
    endtask

    task automatic run(bit double_report);
      start();
      test_first_cycle();
      if (double_report) begin
        test_double_report();
        return;
      end
      test_reset_values();
      test_errors();
      test_strobes();
      test_out_of_order();
      test_interrupts();
      test_halt();
      test_write_read_order();
      test_reset_mid_traffic();
      test_random(1500);
      $display("%0d resets, %0d reports, %0d values left unchecked where the order is free",
               resets, stub.reports_sent, model.unchecked);
    endtask
  endclass

endpackage

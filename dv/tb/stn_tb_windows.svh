// BUFFERS A STREAM MAY TOUCH
class stn_tb_window;
  int              job;
  int              id;
  bit [31:0]       lo;
  bit [31:0]       hi;  // first byte past the buffer
  bit              blocked;  // job held behind a halt
  int              split;  // a second run starts here (soft buffer from k0), 0 if none
  string           held_access;  // first access while blocked, "" if none
  bit              written[];  // strobed bytes of a write window
  byte             image[];  // last value strobed into each byte
  int              strobes;  // byte writes so far
  int              expected_strobes;  // byte writes the job makes, 0 if not counted

  function bit all_written();
    foreach (written[i]) if (!written[i]) return 1'b0;
    return 1'b1;
  endfunction

  function int first_unwritten();
    foreach (written[i]) if (!written[i]) return i;
    return -1;
  endfunction
endclass

class stn_tb_windows;
  stn_tb_window list[$];

  function stn_tb_window add(int job, int id, bit [31:0] lo, bit [31:0] hi, bit blocked);
    stn_tb_window w = new();
    w.job = job;
    w.id = id;
    w.lo = lo;
    w.hi = hi;
    w.blocked = blocked;
    if (!(id inside {STREAM_LLR_RD, STREAM_SB_RD, STREAM_ENC_RD})) begin
      w.written = new[hi - lo];
      w.image = new[hi - lo];
    end
    list.push_back(w);
    return w;
  endfunction

  function void remove_job(int job);
    for (int i = list.size() - 1; i >= 0; i--) begin
      if (list[i].job == job) list.delete(i);
    end
  endfunction

  function void set_blocked(int job, bit blocked);
    foreach (list[i]) begin
      if (list[i].job == job) list[i].blocked = blocked;
    end
  endfunction

  // First access a held job made, "" if none
  function string held_access(int job);
    foreach (list[i]) begin
      if (list[i].job == job && list[i].held_access != "") return list[i].held_access;
    end
    return "";
  endfunction

  function void clear_held_access();
    foreach (list[i]) list[i].held_access = "";
  endfunction

  function stn_tb_window find_job(int job, int id);
    foreach (list[i]) begin
      if (list[i].job == job && list[i].id == id) return list[i];
    end
    return null;
  endfunction

  function void clear();
    list.delete();
  endfunction

  function stn_tb_window find(int id, bit [31:0] lo, bit [31:0] hi);
    foreach (list[i]) begin
      if (list[i].id == id && lo >= list[i].lo && hi <= list[i].hi) return list[i];
    end
    return null;
  endfunction

  // A job behind a halt may run only if it was dispatched before the halt, which the
  // host learns from DISPATCH_IDX later, so its accesses are kept and judged at RESUME.
  function void note_held(stn_tb_window w, string what, longint cycle);
    if (w.held_access == "") w.held_access = $sformatf("%s at cycle %0d", what, cycle);
  endfunction

  // A read burst moves whole words, so read windows end on a word boundary
  function void check_read(int id, bit [31:0] addr, int beats, longint cycle);
    stn_tb_window w = find(id, addr, addr + 32'(8 * beats));
    if (w == null) begin
      stn_tb_report::fail(-1, $sformatf("read ID %0d", id), "inside a buffer of a queued job",
                          $sformatf("0x%08h + %0d beats", addr, beats));
    end else if (w.blocked) begin
      note_held(w, $sformatf("read ID %0d at 0x%08h", id, addr), cycle);
    end
  endfunction

  function bit [7:0] run_lanes(bit [31:0] word, bit [31:0] lo, bit [31:0] hi);
    bit [7:0] lanes = '0;
    for (int lane = 0; lane < 8; lane++) lanes[lane] = word + 32'(lane) >= lo && word + 32'(lane) < hi;
    return lanes;
  endfunction

  // The strobes of a beat are exactly the lanes of its word inside one run of the buffer, so
  // a beat is partial only at the ends of the buffer and at k0 of a soft buffer.
  function void check_strobe(int id, bit [31:0] word, bit [7:0] strb);
    stn_tb_window w;
    bit [31:0]    first = word;
    bit [7:0]     lanes;
    if (strb == '0) return;
    while (!strb[first[2:0]]) first++;
    w = find_write(id, first);
    if (w == null) return;
    if (w.split == 0) begin
      lanes = run_lanes(word, w.lo, w.hi);
    end else if (first < w.lo + 32'(w.split)) begin
      lanes = run_lanes(word, w.lo, w.lo + 32'(w.split));
    end else begin
      lanes = run_lanes(word, w.lo + 32'(w.split), w.hi);
    end
    if (strb != lanes) begin
      stn_tb_report::fail(w.job, $sformatf("WSTRB of ID %0d at 0x%08h", id, word),
                          $sformatf("0x%02h", lanes), $sformatf("0x%02h", strb));
    end
  endfunction

  // Windows of one ID can overlap when HARQ jobs share a soft buffer. Loads run one at a
  // time in ring order, so a write belongs to the earliest job that still has writes to make.
  function stn_tb_window find_write(int id, bit [31:0] addr);
    stn_tb_window last;
    foreach (list[i]) begin
      if (list[i].id != id || addr < list[i].lo || addr >= list[i].hi) continue;
      if (list[i].expected_strobes == 0 || list[i].strobes < list[i].expected_strobes) return list[i];
      last = list[i];
    end
    return last;
  endfunction

  function void check_write(int id, bit [31:0] addr, longint cycle, byte value);
    stn_tb_window w = find_write(id, addr);
    if (w == null) begin
      stn_tb_report::fail(-1, $sformatf("write ID %0d", id), "inside a buffer of a queued job",
                          $sformatf("byte 0x%08h", addr));
      return;
    end
    if (w.blocked) note_held(w, $sformatf("write ID %0d at 0x%08h", id, addr), cycle);
    w.written[addr-w.lo] = 1'b1;
    w.image[addr-w.lo] = value;
    w.strobes++;
  endfunction
endclass

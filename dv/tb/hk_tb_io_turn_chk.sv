// ============================================================================
// hk_tb_io_turn_chk.sv  I/O address readies against the slot rules
// ============================================================================

module hk_tb_io_turn_chk
  import hk_pkg::*;
  import hk_tb_pkg::*;
#(
    parameter int IO_ID_W = 4
) (
    input logic clk,
    input logic rst_n,
    input logic io_arvalid,
    input logic io_arready,
    input logic io_awvalid,
    input logic io_awready,
    input logic io_rvalid,
    input logic io_rready,
    input logic io_rlast,
    input logic io_bvalid,
    input logic io_bready,

    // ---- Stash requests and answers -------------------------------------------------
    input logic       [ IO_ID_W-1:0] io_awid,
    input addr_t                     io_awaddr,
    input stash_req_t                io_awuser,
    input logic       [ IO_ID_W-1:0] io_bid,
    input logic       [         1:0] io_bresp,
    input logic                      lnk_in_valid,
    input chan_e                     lnk_in_ch,
    input logic       [   HDR_W-1:0] lnk_in_hdr,
    input logic                      lnk_out_valid,
    input logic       [   HDR_W-1:0] lnk_out_hdr,
    input logic                      apb_psel,
    input logic                      apb_penable,
    input logic                      apb_pwrite,
    input logic       [        11:0] apb_paddr,
    input logic       [        31:0] apb_pwdata,
    input logic                      apb_pready,
    input logic                      apb_pslverr
);

  localparam int SLOT_W = $clog2(IO_SLOTS + 1) + 1;

  // ---- Handshakes of the cycle --------------------------------------------------
  logic ar_hs;
  logic aw_hs;
  logic freed_r;
  logic freed_b;

  assign ar_hs   = io_arvalid && io_arready;
  assign aw_hs   = io_awvalid && io_awready;
  assign freed_r = io_rvalid && io_rready && io_rlast;
  assign freed_b = io_bvalid && io_bready;

  // ---- Slots, waits and turn from the port ----------------------------------------
  // A slot is in use from the cycle after its AR or AW handshake up to and
  // including the cycle of its last R beat or B handshake.
  logic signed [SLOT_W-1:0] in_use;
  logic                     ar_wait;
  logic                     aw_wait;
  logic                     turn_aw;
  int                       rst_cycle = -1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_use  <= '0;
      ar_wait <= 1'b0;
      aw_wait <= 1'b0;
      turn_aw <= 1'b0;
    end else begin
      in_use  <= in_use + SLOT_W'(ar_hs) + SLOT_W'(aw_hs) - SLOT_W'(freed_r) - SLOT_W'(freed_b);
      ar_wait <= io_arvalid && !io_arready;
      aw_wait <= io_awvalid && !io_awready;
      if (ar_hs != aw_hs) turn_aw <= ar_hs;
    end
  end

  // Cycle of the deassertion, -1 from edge 0 of an assertion on
  always @(posedge clk) begin
    if (!rst_n) rst_cycle <= -1;
    else if (rst_cycle < RST_STEADY_CYCLE) rst_cycle <= rst_cycle + 1;
  end

  // ---- Stashing writes past their B -------------------------------------------------
  // A write that asked for a stash with ENABLE set can keep its slot after B
  // until its tracker is released, which the ports do not show. Such a write
  // is counted as held while its stash is known to be unanswered (its
  // StashData seen and no StashAck taken, or a refusal and no release commit
  // yet), and otherwise goes to a pool of slots that may or may not be free.
  // pool_max bounds how many pool slots are still held. It grows by one per
  // write that enters the pool and shrinks when the readies show the number
  // of free slots, so the check is exact again once every pool slot is seen
  // free.
  //
  // A StashData is tied to its write only when one open write asks for its
  // line and target. The next commit of the line after a write's B closes
  // the write, because a stash of that write would have sent its StashData
  // before it. The check cannot see, and so misses:
  //   * a pool slot freed early or late, as long as the readies fit some
  //     count of free slots between the held and the pooled bound;
  //   * a wait past its second cycle with a free slot when that slot was in
  //     the pool, because only cycles with a free slot shown by a ready or
  //     by the held bound are counted;
  //   * a slot held too long after an ambiguous StashData (two open writes
  //     to one line and target) or after B SLVERR on a write that asked for
  //     a stash, which is pooled at B because a poisoned stash's release is
  //     not seen;
  //   * a pool slot never freed, while the readies never show the port full.
  localparam int W_OPEN = 1;
  localparam int W_HELD = 2;
  localparam int W_RELEASING = 3;
  localparam int W_ANSWERED = 4;
  localparam logic [11:0] STASH_CTRL_ADDR = 12'h050;

  typedef struct {
    longint line;
    int     target;
    int     state;
    int     htid;
    bit     b_done;
  } stash_write_t;

  stash_write_t writes    [int];
  int           by_id     [int] [$];
  dir_entry_t   last_entry[longint];
  int           serial;
  int           held_post;
  int           pool_max;
  int           held_next;
  int           pool_next;
  int           pool_joins;
  bit           stash_enable;

  flit_hdr_t in_hdr;
  flit_hdr_t out_hdr;
  logic      apb_write_end;

  assign in_hdr  = flit_hdr_t'(lnk_in_hdr);
  assign out_hdr = flit_hdr_t'(lnk_out_hdr);
  assign apb_write_end = apb_psel && apb_penable && apb_pready && apb_pwrite && !apb_pslverr
      && apb_paddr == STASH_CTRL_ADDR;

  // Writes still open to a StashData of this line and target
  function automatic int open_match(longint line, int target, output int found);
    int count;
    count = 0;
    found = -1;
    foreach (writes[k]) begin
      if (writes[k].state == W_OPEN && writes[k].line == line && writes[k].target == target) begin
        count++;
        found = k;
      end
    end
    return count;
  endfunction

  function automatic int held_match(int htid, longint line, int target);
    foreach (writes[k])
    if (writes[k].state == W_HELD && writes[k].htid == htid && writes[k].line == line &&
          writes[k].target == target)
      return k;
    return -1;
  endfunction

  // Pool and held counts move with a write's stash
  function automatic void stash_held(int k);
    if (!writes[k].b_done) return;
    held_next++;
    if (pool_next > 0) begin
      pool_next--;
    end else begin
      report($sformatf("write to line %0h sent StashData after its slot was seen free",
                       writes[k].line));
      $error("I/O slot of a stashing write freed before its stash ended");
    end
  endfunction

  // A stash answered before B still holds the slot until some cycle after B
  function automatic void stash_over(int k);
    writes[k].state = W_ANSWERED;
    if (!writes[k].b_done) return;
    held_next--;
    pool_joins++;
    writes.delete(k);
  endfunction

  function automatic void line_committed(longint line, dir_entry_t entry, int tid, bit victim);
    int keys[$];
    foreach (writes[k]) if (writes[k].line == line) keys.push_back(k);
    foreach (keys[i]) begin
      int k;
      k = keys[i];
      if (!victim && writes[k].state == W_RELEASING && writes[k].htid == tid &&
          entry.state == DIR_I) begin
        stash_over(k);
      end else if (writes[k].b_done && writes[k].state == W_OPEN) begin
        writes.delete(k);
      end
    end
    last_entry[line] = entry;
  endfunction

  // The B of a write, in AW order within its ID
  function automatic void write_ended(int id);
    int         k;
    dir_entry_t entry;
    bit         stash_seen;
    if (!by_id.exists(id) || by_id[id].size() == 0) return;
    k = by_id[id].pop_front();
    if (k < 0 || !writes.exists(k)) return;
    writes[k].b_done = 1'b1;
    case (writes[k].state)
      W_HELD, W_RELEASING: held_next++;
      W_ANSWERED: begin
        pool_joins++;
        writes.delete(k);
      end
      W_OPEN: begin
        entry = last_entry.exists(writes[k].line) ? last_entry[writes[k].line] : '0;
        stash_seen = entry.state == DIR_E && int'(entry.owner) == writes[k].target;
        if (stash_seen || io_bresp != 2'b00) pool_joins++;
        else writes.delete(k);
      end
      default: writes.delete(k);
    endcase
  endfunction

  always @(posedge clk) begin
    int k;
    int count;
    if (!rst_n) begin
      writes.delete();
      by_id.delete();
      last_entry.delete();
      serial       = 0;
      stash_enable = 1'b0;
      held_post <= 0;
      pool_max  <= 0;
    end else begin
      held_next  = held_post;
      pool_next  = pool_bound();
      pool_joins = 0;

      // StashData and StashAck at the ports
      if (lnk_out_valid && out_hdr.opcode == OP_STASH_DATA && out_hdr.beat == 1'b0) begin
        count = open_match(longint'(addr_line(out_hdr.addr)), int'(out_hdr.dst), k);
        if (count == 1) begin
          writes[k].state = W_HELD;
          writes[k].htid  = int'(out_hdr.htid);
          stash_held(k);
        end
      end
      if (lnk_in_valid && lnk_in_ch == CH_RSP && in_hdr.opcode == OP_STASH_ACK) begin
        k = held_match(int'(in_hdr.htid), longint'(addr_line(in_hdr.addr)), int'(in_hdr.src));
        if (k >= 0) begin
          if (in_hdr.state == ST_E) stash_over(k);
          else writes[k].state = W_RELEASING;
        end
      end

      // Commits of the cycle
      if (hook_valid) line_committed(longint'(hook_line), hook_entry, int'(hook_tid), 1'b0);
      if (hook_vic_valid) line_committed(longint'(hook_vic_line), '0, -1, 1'b1);

      // Response and address handshakes
      if (freed_b) write_ended(int'(io_bid));
      if (aw_hs) begin
        k = -1;
        if (io_awuser.valid && stash_enable) begin
          k = serial++;
          writes[k] = '{line: longint'(addr_line(io_awaddr)), target: int'(io_awuser.target),
                        state: W_OPEN, htid: -1, b_done: 1'b0};
        end
        by_id[int'(io_awid)].push_back(k);
      end
      if (apb_write_end) stash_enable = apb_pwdata[0];

      held_post <= held_next;
      pool_max  <= pool_next + pool_joins;
    end
  end

  // ---- Expected readies ---------------------------------------------------------------
  int   free;
  int   free_lo;
  logic live;
  logic exp_ar;
  logic exp_aw;
  logic readies_fit;

  function automatic logic [1:0] readies_for(int slots);
    if (slots <= 0) return 2'b00;
    if (slots >= 2) return 2'b11;
    if (ar_wait != aw_wait) return {ar_wait, aw_wait};
    return {!turn_aw, turn_aw};
  endfunction

  always_comb begin
    free    = IO_SLOTS - int'(in_use) - held_post;
    free_lo = free - pool_max;
    if (free_lo < 0) free_lo = 0;
    live = rst_cycle >= RST_IO_CYCLE;
    {exp_ar, exp_aw} = readies_for(free);
    readies_fit = 1'b0;
    for (int f = free_lo; f <= free && f <= free_lo + 2; f++)
    if (readies_for(f) == {io_arready, io_awready}) readies_fit = 1'b1;
  end

  // Most pool slots still held, from the readies of the cycle
  function automatic int pool_bound();
    int bound;
    if (!live || !readies_fit) return pool_max;
    if (!io_arready && !io_awready) bound = free;
    else if (io_arready != io_awready) bound = free - 1;
    else bound = free - 2;
    if (bound < 0) bound = 0;
    return bound < pool_max ? bound : pool_max;
  endfunction

  // ---- Port history for failure reports -------------------------------------------------
  localparam int HISTORY = 4;

  string history[HISTORY];

  always @(posedge clk) begin
    for (int i = HISTORY - 1; i > 0; i--) history[i] <= history[i-1];
    history[0] <= $sformatf(
        "cycle %0d: free %0d to %0d waits AR %0d AW %0d turn %s, AR %0d/%0d AW %0d/%0d, last R %0d, B %0d",
        cycle,
        free_lo,
        free,
        ar_wait,
        aw_wait,
        turn_aw ? "AW" : "AR",
        io_arvalid,
        io_arready,
        io_awvalid,
        io_awready,
        freed_r,
        freed_b
    );
  end

  function automatic void report(string msg);
    $display("TB ERROR cycle=%0d %s", cycle, msg);
    for (int i = HISTORY - 1; i >= 0; i--) $display("  %s", history[i]);
    $display(
        "  cycle %0d: free %0d to %0d waits AR %0d AW %0d turn %s, AR %0d/%0d AW %0d/%0d, last R %0d, B %0d",
        cycle, free_lo, free, ar_wait, aw_wait, turn_aw ? "AW" : "AR", io_arvalid, io_arready, io_awvalid,
        io_awready, freed_r, freed_b);
    tb_errors++;
  endfunction

  // I/O never holds more than its 16 slots, counting the stashing writes known
  // to hold one past B
  a_slot_count :
  assert property (@(posedge clk) live |-> free >= 0 && free <= IO_SLOTS)
  else begin
    report($sformatf("I/O slots in use out of range: %0d before B, %0d stashing past B", in_use,
                     held_post));
    $error("I/O slots in use out of range");
  end

  // Exact while no pool slot can be held, else any count of free slots the
  // pool allows
  a_readies :
  assert property (@(posedge clk) live |-> readies_fit)
  else begin
    if (free_lo == free)
      report($sformatf(
             "I/O readies AR %0d AW %0d, expected %0d %0d", io_arready, io_awready, exp_ar, exp_aw));
    else
      report($sformatf("I/O readies AR %0d AW %0d, expected those of %0d to %0d free slots",
                       io_arready, io_awready, free_lo, free));
    $error("I/O readies against the slot rules");
  end

  // ---- Wait bound -----------------------------------------------------------------------
  // A waiting channel is accepted in the first or the second cycle with a free
  // slot, counted from the start of its wait. A cycle counts when a slot is
  // free whatever the pool holds, or when a ready shows one.
  int ar_free_seen;
  int aw_free_seen;
  int ar_free_next;
  int aw_free_next;
  int ar_wait_cycles;
  int aw_wait_cycles;

  // Figures for the tests
  int ar_accepts = 0;
  int aw_accepts = 0;
  int ar_free_worst = 0;
  int aw_free_worst = 0;
  int ar_wait_worst = 0;
  int aw_wait_worst = 0;
  int contested = 0;
  int full_cycles = 0;

  logic slot_free;

  assign slot_free    = free_lo > 0 || io_arready || io_awready;
  assign ar_free_next = ar_free_seen + int'(slot_free);
  assign aw_free_next = aw_free_seen + int'(slot_free);

  always @(posedge clk) begin
    if (!rst_n || !live) begin
      ar_free_seen   <= 0;
      aw_free_seen   <= 0;
      ar_wait_cycles <= 0;
      aw_wait_cycles <= 0;
    end else begin
      if (ar_hs) ar_accepts <= ar_accepts + 1;
      if (aw_hs) aw_accepts <= aw_accepts + 1;
      if (free_lo == 1 && free == 1 && ar_wait && aw_wait) contested <= contested + 1;
      if (free == 0) full_cycles <= full_cycles + 1;

      if (!ar_wait || ar_hs) begin
        ar_free_seen   <= 0;
        ar_wait_cycles <= 0;
        if (ar_wait && ar_free_next > ar_free_worst) ar_free_worst <= ar_free_next;
        if (ar_wait && ar_wait_cycles + 1 > ar_wait_worst) ar_wait_worst <= ar_wait_cycles + 1;
      end else begin
        ar_free_seen   <= ar_free_next;
        ar_wait_cycles <= ar_wait_cycles + 1;
      end

      if (!aw_wait || aw_hs) begin
        aw_free_seen   <= 0;
        aw_wait_cycles <= 0;
        if (aw_wait && aw_free_next > aw_free_worst) aw_free_worst <= aw_free_next;
        if (aw_wait && aw_wait_cycles + 1 > aw_wait_worst) aw_wait_worst <= aw_wait_cycles + 1;
      end else begin
        aw_free_seen   <= aw_free_next;
        aw_wait_cycles <= aw_wait_cycles + 1;
      end
    end
  end

  a_ar_wait_bound :
  assert property (@(posedge clk) live && ar_wait |-> (ar_hs ? ar_free_next <= 2 : ar_free_next < 2))
  else begin
    report("AR waits past its second cycle with a free slot");
    $error("AR wait bound");
  end

  a_aw_wait_bound :
  assert property (@(posedge clk) live && aw_wait |-> (aw_hs ? aw_free_next <= 2 : aw_free_next < 2))
  else begin
    report("AW waits past its second cycle with a free slot");
    $error("AW wait bound");
  end

endmodule

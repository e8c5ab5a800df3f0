// ============================================================================
// hk_tb_net.svh  Reordering network and home link credits
// ============================================================================

class hk_tb_net;
  hk_tb_rng rng;

  // ---- Flits in flight ---------------------------------------------------------
  // A timing wheel indexed by delivery cycle. A flit sent with zero delay lands
  // in the slot being drained and is delivered in the same cycle.
  tb_flit_t wheel     [ WHEEL] [$];
  int       in_flight;

  // ---- Home inbound port -------------------------------------------------------
  tb_flit_t port_q    [     $];
  int       in_credit [     3];
  int       in_stall  [     3];

  // ---- Home outbound credits -----------------------------------------------------
  int       out_owed  [NUM_CH];
  int       out_stall [NUM_CH];

  function new(int seed_value);
    rng = new(seed_value, 1000);
    reset();
  endfunction

  function void reset();
    foreach (wheel[i]) wheel[i].delete();
    port_q.delete();
    in_flight = 0;
    foreach (in_credit[i]) in_credit[i] = 0;
    foreach (in_stall[i]) in_stall[i] = 0;
    foreach (out_owed[i]) out_owed[i] = 0;
    foreach (out_stall[i]) out_stall[i] = 0;
  endfunction

  // Receiver buffers are empty after reset: the home gets their full depth.
  function void grant_out_depth();
    out_owed[CH_RSP] = out_depth;
    out_owed[CH_DAT] = out_depth;
    out_owed[CH_SNP] = out_depth;
  endfunction

  function int busy();
    return in_flight + port_q.size();
  endfunction

  function void send(tb_flit_t f);
    int delay;
    delay = rng.range(net_delay_min, net_delay_max) + net_extra[f.hdr.opcode] +
        net_extra_src[f.src];
    if (f.hdr.opcode == OP_STASH_ACK) delay += stash_ack_hold;
    if (delay > MAX_DELAY) delay = MAX_DELAY;
    if (delay < 0) delay = 0;
    wheel[(cycle+delay)%WHEEL].push_back(f);
    in_flight++;
  endfunction

  // Flits due now, one at a time in random order
  function bit pop_due(output tb_flit_t f);
    int slot;
    int index;
    slot = cycle % WHEEL;
    if (wheel[slot].size() == 0) return 1'b0;
    index = rng.range(0, wheel[slot].size() - 1);
    f = wheel[slot][index];
    wheel[slot].delete(index);
    in_flight--;
    return 1'b1;
  endfunction

  function void defer(tb_flit_t f);
    wheel[(cycle+1)%WHEEL].push_back(f);
    in_flight++;
  endfunction

  function void arrive_home(tb_flit_t f);
    port_q.push_back(f);
  endfunction

  // ---- Inbound injection ---------------------------------------------------------
  // One flit per cycle, only with a credit, picked at random among the flits
  // waiting at the port whose channel is neither stalled nor skipped.
  function bit pick_inbound(output tb_flit_t f);
    int candidates[$];
    bit open[3];
    int index;
    for (int ch = 0; ch < 3; ch++) begin
      if (in_stall[ch] > 0) in_stall[ch]--;
      else if (rng.pm(in_stall_pm)) in_stall[ch] = rng.range(1, in_stall_len);
      open[ch] = in_stall[ch] == 0 && in_credit[ch] > 0 && !rng.pct(in_skip_pct[ch]);
    end
    foreach (port_q[i]) if (open[port_q[i].ch]) candidates.push_back(i);
    if (candidates.size() == 0) return 1'b0;
    index = candidates[rng.range(0, candidates.size()-1)];
    f = port_q[index];
    port_q.delete(index);
    in_credit[f.ch]--;
    return 1'b1;
  endfunction

  // ---- Outbound credit return ------------------------------------------------------
  function bit [NUM_CH-1:0] out_returns();
    bit [NUM_CH-1:0] pulses;
    pulses = '0;
    for (int ch = 1; ch < NUM_CH; ch++) begin
      if (out_stall[ch] > 0) out_stall[ch]--;
      else if (rng.pm(out_stall_pm)) out_stall[ch] = rng.range(1, out_stall_len);
      if (out_owed[ch] > 0 && out_stall[ch] == 0 && rng.pct(out_rtn_pct[ch])) begin
        pulses[ch] = 1'b1;
        out_owed[ch]--;
      end
    end
    return pulses;
  endfunction
endclass

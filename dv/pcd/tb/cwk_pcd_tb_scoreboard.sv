// ============================================================================
// cwk_pcd_tb_scoreboard.sv : stream, set and register checks against the model
// ============================================================================

module cwk_pcd_tb_scoreboard
  import cwk_pcd_pkg::*;
  import cwk_pcd_tb_pkg::*;
  import cwk_pcd_tb_model_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input logic                  s_tvalid,
  input logic                  s_tready,
  input logic [    DATA_W-1:0] s_tdata,
  input logic [TUSER_IN_W-1:0] s_tuser,
  input logic                  s_tlast,

  input logic                   m_tvalid,
  input logic                   m_tready,
  input logic [     DATA_W-1:0] m_tdata,
  input logic [TUSER_OUT_W-1:0] m_tuser,
  input logic                   m_tlast,

  input logic              c_tvalid,
  input logic              c_tready,
  input logic [DATA_W-1:0] c_tdata,
  input logic              c_tlast,

  input logic                 fb_rd_en,
  input logic [FB_ADDR_W-1:0] fb_rd_addr,
  input logic                 fb_wr_en,
  input logic [FB_ADDR_W-1:0] fb_wr_addr,
  input logic                 ff_rd_en,
  input logic [FF_ADDR_W-1:0] ff_rd_addr,
  input logic                 ff_wr_en,
  input logic [FF_ADDR_W-1:0] ff_wr_addr,

  input logic        psel,
  input logic        penable,
  input logic        pwrite,
  input logic [11:0] paddr,
  input logic [31:0] pwdata,
  input logic [ 3:0] pstrb,
  input logic        pready,
  input logic        pslverr
);

  localparam longint unsigned REPORT_LIMIT = 8;

  typedef struct {
    in_beat_t        beat;
    longint unsigned accept_cycle;
  } owed_t;

  // A tone is in flight from its first beat until its last feedforward read.
  typedef struct {
    int unsigned     tone;
    longint unsigned start_cycle;
    int unsigned     reads;
    bit              active;
  } flight_t;

  // A started tone whose header read has not been seen. The model's words of
  // its set are taken when the model fixes the set, at the first beat, or
  // for a beat held in the ingress once it has left the holding entry.
  typedef struct {
    int unsigned       tone;
    bit                held;
    logic [DATA_W-1:0] words[];
  } header_wait_t;

  // ==========================================================================
  // State
  // ==========================================================================
  owed_t                    owed                  [      $];
  flight_t                  flights               [      $];
  header_wait_t             header_waits          [      $];
  int unsigned              snap_tones            [      $];
  logic        [DATA_W-1:0] snap_words            [      $];

  // Host RAM read posted by HOST_CMD and not yet seen at the RAM port
  logic        [      31:0] host_addr = '0;
  bit                       host_pending = 1'b0;
  longint unsigned          host_reads_seen = 0;
  longint unsigned          held_starts = 0;
  int unsigned              last_started_tone = 0;
  longint unsigned          held_resolve_cycle = 0;

  // Cycles of port events that the tests of requests that meet time against
  longint unsigned          last_drop_cycle = 0;
  longint unsigned          apb_setup_cycle = 0;
  longint unsigned          last_read_setup_cycle = 0;
  longint unsigned          last_write_cycle = 0;
  longint unsigned          host_read_cycle = 0;
  bit                       write_cycles_enable = 1'b0;
  longint unsigned          write_cycle           [longint unsigned];

  // Tag of the last precoded beat of each tone, by symbol and tone
  int unsigned              egress_tag            [longint unsigned];

  longint unsigned          cycle = 0;
  longint unsigned          beats_in = 0;
  longint unsigned          beats_out = 0;
  longint unsigned          beats_bypassed = 0;
  longint unsigned          beats_lost = 0;
  longint unsigned          tones_started = 0;
  longint unsigned          tones_aborted = 0;
  longint unsigned          packets_accepted = 0;
  longint unsigned          packets_dropped = 0;
  longint unsigned          coef_beats = 0;
  longint unsigned          mismatches = 0;
  longint unsigned          set_errors = 0;
  longint unsigned          apb_errors = 0;
  longint unsigned          snapshots = 0;
  int unsigned              watchdog_limit = 4000;
  int unsigned              idle_cycles = 0;
  bit                       watchdog_fired = 1'b0;
  bit                       snapshot_enable = 1'b1;
  bit                       flight_enable = 1'b1;

  // Latency of precoded tones, measured while the sink is always ready
  bit                       latency_enable = 1'b0;
  int unsigned              latency_max = 0;
  int unsigned              latency_min = '1;
  longint unsigned          latency_sum = 0;
  longint unsigned          latency_tones = 0;
  longint unsigned          tone_first_cycle = 0;
  bit                       tone_first_seen = 1'b0;
  int unsigned              beat_offset_max       [NUM_LANES] = '{default: 0};
  longint unsigned          ingress_tone_start = 0;

  // Outputs handed to the channel library
  bit                       capture_enable = 1'b0;
  logic        [     511:0] capture_x;
  longint unsigned          captured_tones = 0;

  // A symbol's first beat in this cycle, and configuration writes that met
  // one in the same cycle
  bit                       symbol_started = 1'b0;
  longint unsigned          config_meets = 0;

  // Cycle of the last accepted packet beat, for the commit-hold test
  longint unsigned          last_packet_cycle = 0;
  int unsigned              last_packet_tone = 0;


  function automatic void clear_counts();
    beats_in         = 0;
    beats_out        = 0;
    beats_bypassed   = 0;
    beats_lost       = 0;
    tones_started    = 0;
    tones_aborted    = 0;
    mismatches       = 0;
    idle_cycles      = 0;
    watchdog_fired   = 1'b0;
    latency_clear();
  endfunction

  function automatic void latency_clear();
    latency_max     = 0;
    latency_min     = '1;
    latency_sum     = 0;
    latency_tones   = 0;
    tone_first_seen = 1'b0;
    foreach (beat_offset_max[g]) beat_offset_max[g] = 0;
  endfunction

  function automatic int unsigned owed_count();
    return owed.size();
  endfunction

  function automatic int unsigned flights_active();
    int unsigned count;
    count = 0;
    foreach (flights[i]) if (flights[i].active) count++;
    return count;
  endfunction

  function automatic void set_error(input string message);
    set_errors = set_errors + 1;
    if (set_errors <= REPORT_LIMIT) $error("%s", message);
  endfunction

  // ==========================================================================
  // Ingress
  // ==========================================================================
  // The model's words of a tone's set, at the moment the model fixes it
  function automatic void model_set_words(input int unsigned tone, ref logic [DATA_W-1:0] words[]);
    words = new[WB + WP];
    for (int w = 0; w < WB; w++) words[w] = model_image(MODEL_RAM_FB, fb_address(tone, w));
    for (int w = 0; w < WP; w++) words[WB+w] = model_image(MODEL_RAM_FF, ff_address(tone, w));
  endfunction

  // A tone uses the set that the RAMs hold at its header read, so the RAMs
  // are compared with the model's set at that read, once the edge's writes
  // have landed (a write in the same cycle would not reach the read).
  function automatic void take_snapshot(input header_wait_t wait_entry);
    if (!snapshot_enable) return;
    snap_tones.push_back(wait_entry.tone);
    foreach (wait_entry.words[w]) snap_words.push_back(wait_entry.words[w]);
  endfunction

  function automatic void start_flight(input int unsigned tone);
    flight_t flight;
    flight.tone        = tone;
    flight.start_cycle = cycle;
    flight.reads       = 0;
    flight.active      = 1'b1;
    if (flight_enable) flights.push_back(flight);
  endfunction

  // A held first beat has left the holding entry: the model takes its set
  // now, and the tone enters flight.
  function automatic void resolve_held(input int index);
    held_resolve_cycle = cycle;
    void'(pcd_model_header_read(int'(header_waits[index].tone)));
    model_set_words(header_waits[index].tone, header_waits[index].words);
    header_waits[index].held = 1'b0;
    start_flight(header_waits[index].tone);
  endfunction

  function automatic void resolve_all_held();
    foreach (header_waits[i]) if (header_waits[i].held) resolve_held(i);
  endfunction

  function automatic void end_last_flight();
    for (int i = flights.size() - 1; i >= 0; i--) begin
      if (flights[i].active) begin
        flights[i].active = 1'b0;
        return;
      end
    end
  endfunction

  function automatic void take_offset(input owed_t entry);
    tuser_in_t   user;
    int unsigned offset;
    user = entry.beat.user;
    if (user.base.group == 0) begin
      ingress_tone_start = entry.accept_cycle;
    end else if (latency_enable) begin
      offset = int'(entry.accept_cycle - ingress_tone_start);
      if (offset > beat_offset_max[user.base.group]) beat_offset_max[user.base.group] = offset;
    end
  endfunction

  function automatic void sample_ingress();
    symbol_started = 1'b0;
    if (rst_n && s_tvalid && s_tready) begin
      owed_t        entry;
      int           flags;
      header_wait_t wait_entry;
      // no beat is accepted while the holding entry is taken
      resolve_all_held();
      entry.beat.data    = s_tdata;
      entry.beat.user    = s_tuser;
      entry.beat.last    = s_tlast;
      entry.accept_cycle = cycle;
      owed.push_back(entry);
      beats_in = beats_in + 1;
      take_offset(entry);
      flags = pcd_model_data_beat(s_tdata, s_tuser, int'(s_tlast));
      if ((flags & MODEL_BEAT_MALFORMED) != 0) begin
        tuser_in_t user;
        user = s_tuser;
        $display("[%0t] ingress beat %0d (symbol %0d tone %0d group %0d%s) makes its symbol malformed",
                 $time, beats_in - 1, user.base.symbol, user.base.tone, user.base.group,
                 s_tlast ? " TLAST" : "");
      end
      symbol_started = (flags & MODEL_BEAT_SYMBOL) != 0;
      if ((flags & MODEL_BEAT_ABORT) != 0) begin
        tones_aborted = tones_aborted + 1;
        end_last_flight();
        drop_aborted_wait();
      end
      if ((flags & MODEL_BEAT_START) != 0) begin
        tones_started   = tones_started + 1;
        wait_entry.tone = int'(pcd_model_started_tone());
        // a first beat that closes a symbol with a tone open is held
        wait_entry.held = (flags & MODEL_BEAT_ABORT) != 0;
        if (wait_entry.held) begin
          held_starts = held_starts + 1;
        end else begin
          model_set_words(wait_entry.tone, wait_entry.words);
          start_flight(wait_entry.tone);
        end
        header_waits.push_back(wait_entry);
        last_started_tone = wait_entry.tone;
      end
      while (flights.size() != 0 && !flights[0].active) void'(flights.pop_front());
    end
  endfunction

  // ==========================================================================
  // Coefficient stream
  // ==========================================================================
  function automatic void sample_coef();
    if (rst_n && c_tvalid && c_tready) begin
      int result;
      coef_beats = coef_beats + 1;
      result = pcd_model_coef_beat(c_tdata, int'(c_tlast));
      if (result == MODEL_PKT_ACCEPTED) begin
        packets_accepted  = packets_accepted + 1;
        last_packet_cycle = cycle;
      end
      if (result == MODEL_PKT_DROPPED) begin
        packets_dropped = packets_dropped + 1;
        last_drop_cycle = cycle;
      end
    end
  endfunction

  // ==========================================================================
  // Set atomicity
  // ==========================================================================
  // A host read is posted by HOST_CMD and appears once at the RAM port, at
  // the address of HOST_ADDR. A read there counts as the host's unless it is
  // the next word of a tone in flight; should the host's read come first,
  // the datapath's read of the same word is taken as the host's instead, so
  // every flight still counts WP reads.
  function automatic bit host_read(input bit ff_ram, input int unsigned address);
    if (!host_pending || host_addr[31] != ff_ram) return 1'b0;
    if (ff_ram && address != (int'(host_addr[16:0]) & ((1 << FF_ADDR_W) - 1))) return 1'b0;
    if (!ff_ram && address != (int'(host_addr[16:0]) & ((1 << FB_ADDR_W) - 1))) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int flight_of(input int unsigned tone);
    foreach (flights[i]) begin
      if (flights[i].active && flights[i].tone == tone && flights[i].start_cycle < cycle) return i;
    end
    return -1;
  endfunction

  function automatic void sample_ff_read();
    int unsigned tone;
    int unsigned word;
    int          index;
    tone  = int'(ff_rd_addr) / SP;
    word  = int'(ff_rd_addr) % SP;
    index = flight_of(tone);
    if (host_read(1'b1, int'(ff_rd_addr)) && (index < 0 || flights[index].reads != word)) begin
      host_pending    = 1'b0;
      host_read_cycle = cycle;
      host_reads_seen = host_reads_seen + 1;
      return;
    end
    if (word < WP && index >= 0) begin
      flights[index].reads++;
      if (flights[index].reads == WP) flights[index].active = 1'b0;
    end
    while (flights.size() != 0 && !flights[0].active) void'(flights.pop_front());
  endfunction

  // The header read of a tone is the first read of its words.
  function automatic void sample_fb_read();
    int unsigned tone;
    int          index;
    tone  = int'(fb_rd_addr) / SB;
    index = -1;
    foreach (header_waits[i]) begin
      if (header_waits[i].tone == tone) begin
        index = i;
        break;
      end
    end
    if (host_read(1'b0, int'(fb_rd_addr)) && (index < 0 || int'(fb_rd_addr) % SB != 0)) begin
      host_pending    = 1'b0;
      host_read_cycle = cycle;
      host_reads_seen = host_reads_seen + 1;
      return;
    end
    if (int'(fb_rd_addr) % SB != 0 || index < 0) return;
    if (header_waits[index].held) resolve_held(index);
    take_snapshot(header_waits[index]);
    header_waits.delete(index);
  endfunction

  function automatic void sample_reads();
    if (!rst_n) return;
    if (ff_rd_en) sample_ff_read();
    if (fb_rd_en) sample_fb_read();
  endfunction

  // An aborted tone that has not read its header never will, and a read
  // that comes for it all the same finds no entry and is let pass.
  function automatic void drop_aborted_wait();
    int last;
    last = header_waits.size() - 1;
    if (last >= 0 && header_waits[last].tone == last_started_tone) header_waits.delete(last);
  endfunction

  function automatic void check_write(input string ram, input int unsigned tone,
                                      input int unsigned word);
    foreach (flights[i]) begin
      if (flights[i].active && flights[i].tone == tone && flights[i].start_cycle < cycle) begin
        set_error($sformatf(
                  "%s RAM write to tone %0d word %0d while the tone is in flight (first beat at cycle %0d, %0d of %0d reads)",
                  ram, tone, word, flights[i].start_cycle, flights[i].reads, WP));
        break;
      end
    end
  endfunction

  // Last write cycle of a RAM word, kept while a test asks for it
  function automatic longint unsigned write_key(input bit ff_ram, input int unsigned address);
    return {31'd0, ff_ram, 32'(address)};
  endfunction

  function automatic void sample_writes();
    if (!rst_n) return;
    if (write_cycles_enable && fb_wr_en) write_cycle[write_key(1'b0, int'(fb_wr_addr))] = cycle;
    if (write_cycles_enable && ff_wr_en) write_cycle[write_key(1'b1, int'(ff_wr_addr))] = cycle;
    if (fb_wr_en && int'(fb_wr_addr) % SB < WB) begin
      check_write("feedback", int'(fb_wr_addr) / SB, int'(fb_wr_addr) % SB);
    end
    if (ff_wr_en && int'(ff_wr_addr) % SP < WP) begin
      check_write("feedforward", int'(ff_wr_addr) / SP, int'(ff_wr_addr) % SP);
    end
  endfunction

  // The words a tone starts with must be its model set.
  always @(negedge clk) begin
    while (snap_tones.size() != 0) begin
      int unsigned       tone;
      logic [DATA_W-1:0] expected;
      logic [DATA_W-1:0] seen;
      int                wrong;
      tone  = snap_tones.pop_front();
      wrong = 0;
      for (int w = 0; w < WB + WP; w++) begin
        expected = snap_words.pop_front();
        seen = (w < WB) ? tb.u_fb_ram.peek(fb_address(tone, w)) :
            tb.u_ff_ram.peek(ff_address(tone, w - WB));
        if (seen !== expected && wrong == 0) begin
          wrong = 1;
          set_error($sformatf(
                    "tone %0d starts with %s word %0d %032h, model set %032h", tone,
                    (w < WB) ? "feedback" : "feedforward", (w < WB) ? w : w - WB, seen, expected));
        end
      end
      snapshots = snapshots + 1;
    end
  end

  // ==========================================================================
  // Egress
  // ==========================================================================
  function automatic void report(input string what, input owed_t entry, input out_beat_t seen,
                                 input out_beat_t expected);
    tuser_in_t user;
    user       = entry.beat.user;
    mismatches = mismatches + 1;
    if (mismatches <= REPORT_LIMIT) begin
      $error(
          "egress beat %0d (symbol %0d tone %0d group %0d): %s\n  seen     data %032h user %014h last %0b\n  expected data %032h user %014h last %0b\n  input    data %032h codes %04h",
          beats_out, user.base.symbol, user.base.tone, user.base.group, what, seen.data, seen.user,
          seen.last, expected.data, expected.user, expected.last, entry.beat.data, user.codes);
    end
  endfunction

  function automatic void take_latency(input owed_t entry, input tuser_out_t seen_user);
    tuser_in_t   user;
    int unsigned latency;
    user = entry.beat.user;
    if (seen_user.bypass) begin
      tone_first_seen = 1'b0;
      return;
    end
    if (user.base.group == 0) begin
      tone_first_seen  = 1'b1;
      tone_first_cycle = entry.accept_cycle;
    end
    if (int'(user.base.group) == GROUPS - 1 && tone_first_seen && latency_enable) begin
      latency       = int'(cycle - tone_first_cycle);
      latency_sum   = latency_sum + longint'(latency);
      latency_tones = latency_tones + 1;
      if (latency > latency_max) latency_max = latency;
      if (latency < latency_min) latency_min = latency;
      tone_first_seen = 1'b0;
    end
  endfunction

  function automatic void take_capture(input owed_t entry, input tuser_out_t seen_user);
    tuser_in_t user;
    user = entry.beat.user;
    if (!capture_enable || seen_user.bypass) return;
    capture_x[128*user.base.group+:128] = m_tdata;
    if (int'(user.base.group) == GROUPS - 1) begin
      pcd_dpi_chan_receive(int'(user.base.tone), capture_x);
      captured_tones = captured_tones + 1;
    end
  endfunction

  function automatic void sample_egress();
    if (rst_n && m_tvalid && m_tready) begin
      out_beat_t            seen;
      out_beat_t            expected;
      tuser_out_t           seen_user;
      owed_t                entry;
      bit [     DATA_W-1:0] data;
      bit [TUSER_OUT_W-1:0] user;
      int                   last;
      int                   result;

      seen.data = m_tdata;
      seen.user = m_tuser;
      seen.last = m_tlast;
      seen_user = m_tuser;
      if (seen_user.bypass) beats_bypassed = beats_bypassed + 1;

      if (owed.size() == 0) begin
        mismatches = mismatches + 1;
        $error("egress beat %0d with no ingress beat owed: user %014h", beats_out, seen.user);
      end else begin
        entry = owed.pop_front();

        // order and sideband, from the ingress beat itself
        if (seen_user.base != entry.beat.user[$bits(tuser_base_t)-1:0] ||
            seen.last != entry.beat.last) begin
          expected      = '0;
          expected.user = {9'h000, entry.beat.user[$bits(tuser_base_t)-1:0]};
          expected.last = entry.beat.last;
          report("sideband or TLAST differs from the ingress beat (lost, duplicated or reordered)",
                 entry, seen, expected);
        end

        // data, bypass flag and tag, from the model
        result        = pcd_model_pop_beat(data, user, last);
        expected.data = data;
        expected.user = user;
        expected.last = last != 0;
        if (result == MODEL_POP_EMPTY) begin
          report("the model owes no beat", entry, seen, expected);
        end else if (result == MODEL_POP_UNRESOLVED) begin
          report("beat left before its tone was complete", entry, seen, expected);
        end else if (seen != expected) begin
          report("data, bypass, tag or TLAST differs from the model", entry, seen, expected);
        end
        if (!seen_user.bypass) begin
          egress_tag[{32'(seen_user.base.symbol), 32'(seen_user.base.tone)}] = 32'(seen_user.tag);
        end
        take_latency(entry, seen_user);
        take_capture(entry, seen_user);
      end
      beats_out = beats_out + 1;
    end
  endfunction

  // ==========================================================================
  // Register writes
  // ==========================================================================
  // A write takes effect at the end of its access phase, after a beat
  // accepted in the same cycle, so the model sees it after the streams.
  longint unsigned apb_writes = 0;
  bit              apb_check_skip = 1'b0;

  function automatic void sample_apb();
    if (rst_n && psel && !penable) apb_setup_cycle = cycle;
    if (rst_n && psel && penable && pready && !pwrite) last_read_setup_cycle = apb_setup_cycle;
    if (rst_n && psel && penable && pready && pwrite) begin
      int expected;
      apb_writes = apb_writes + 1;
      last_write_cycle = cycle;
      if (paddr == REG_HOST_ADDR && !pslverr) begin
        for (int b = 0; b < 4; b++) if (pstrb[b]) host_addr[8*b+:8] = pwdata[8*b+:8];
      end
      if (paddr == REG_HOST_CMD && !pslverr) host_pending = 1'b1;
      if (symbol_started && (paddr == REG_LINE_ENABLE || paddr == REG_CTRL ||
                             paddr == REG_TONE_COUNT)) begin
        config_meets = config_meets + 1;
      end
      expected   = pcd_model_apb_write(int'(paddr), int'(pwdata), int'(pstrb));
      if (!apb_check_skip && pslverr !== (expected == MODEL_SLVERR)) begin
        apb_errors = apb_errors + 1;
        $error("write 0x%03h data 0x%08h strobe %04b: PSLVERR %0b, model %0d", paddr, pwdata,
               pstrb, pslverr, expected);
      end
    end
  endfunction

  // ==========================================================================
  // Reset and watchdog
  // ==========================================================================
  // Beats inside the block are lost in a reset, so their debts go too.
  always @(negedge rst_n) begin
    beats_lost = beats_lost + longint'(owed.size());
    owed.delete();
    flights.delete();
    header_waits.delete();
    host_pending = 1'b0;
    host_addr    = '0;
    snap_tones.delete();
    snap_words.delete();
    tone_first_seen = 1'b0;
    model_reset();
  end

  // Counts only cycles in which the sink would take a beat.
  function automatic void watchdog_step();
    if (!rst_n || owed.size() == 0 || (m_tvalid && m_tready)) begin
      idle_cycles = 0;
    end else if (m_tready) begin
      idle_cycles = idle_cycles + 1;
      if (idle_cycles == watchdog_limit) begin
        watchdog_fired = 1'b1;
        $error("watchdog: no egress beat for %0d ready cycles with %0d beats owed", watchdog_limit,
               owed.size());
      end
    end
  endfunction

  // Egress before ingress, so a beat is never owed and paid in one cycle;
  // reads before packet beats and writes, so a header read takes the set
  // before a packet that ends in its cycle, and a write in the cycle of a
  // tone's last read passes, as the RAM returns the old word.
  always @(posedge clk) begin
    cycle = cycle + 1;
    watchdog_step();
    sample_egress();
    sample_ingress();
    sample_reads();
    sample_coef();
    sample_writes();
    sample_apb();
  end

  // ==========================================================================
  // Drain
  // ==========================================================================
  task automatic drain(input int unsigned max_cycles, output bit done);
    int unsigned waited;
    waited = 0;
    while (owed.size() != 0 && waited < max_cycles && !watchdog_fired) begin
      @(posedge clk);
      waited++;
    end
    done = owed.size() == 0;
    if (!done) begin
      $error("drain: %0d beats still owed after %0d cycles", owed.size(), waited);
    end
  endtask

endmodule

typedef enum int {
  CountBusyTag,
  CountBadOpcode,
  CountIdleCancel,
  CountUnknownId,
  CountBadLength,
  CountReadFault,
  CountMiscorrection,
  CountTimeout,
  CountKinds
} count_e;

// rebuild counters from 0x074 on
typedef enum int {
  CountRebuildStart,
  CountRebuildDone,
  CountRebuildFail,
  CountStripeMismatch,
  CountRebuildCrc,
  RebuildCountKinds
} rebuild_count_e;

// statistics window, word index = (byte address - 0x800) / 4
localparam int StatsWords = 128;
localparam int StatsTier = 0;
localparam int StatsStatus = 8;
localparam int StatsPasses = 16;
localparam int StatsIterations = 32;
localparam int StatsDie = 64;

// leftover reads of a failed multi-read tier: four queued commands and one being formed
localparam int LeftoverMax = 5;

// Lower bounds on when a decode can end, used to decide whether a kill came before it. A
// min-sum result needs the 72 load columns and one cycle a block for each iteration before
// the last, and the kill is given 16 cycles to reach the decoder.
localparam int LoadCyclesMin = 72;
localparam int IterationCyclesMin = 273;
localparam int KillReach = 16;

class tvn_tb_history_version;
  int offsets[ReadLevelCount];
  longint earliest;
  longint latest;
  tvn_tb_request writer;
  // the history can hold these offsets once every write so far has landed
  bit settled;
endclass

class tvn_tb_scoreboard;
  tvn_tb_config cfg;
  tvn_tb_nand flash;
  bit tracker_built;
  bit bit_flip_built;
  bit stats_built;
  bit counts_exact = 1;
  bit release_memory;
  int errors;
  int max_errors = 20;

  tvn_tb_request busy[int];
  tvn_tb_request by_page[longint];
  tvn_tb_request all[$];
  tvn_tb_read owner[int];
  int serial;

  // expected counter values as a range, because a kill racing a burst may or may not count it
  int count_low[CountKinds];
  int count_high[CountKinds];
  int rebuild_low[RebuildCountKinds];
  int rebuild_high[RebuildCountKinds];
  int stats_low[StatsWords];
  int stats_high[StatsWords];
  int event_seen[7];
  // a burst charged to a read it does not answer hides which decodes ran
  bit decodes_unknown;

  // offset history by die, every version with the window in which its write can land
  tvn_tb_history_version offset_history[32][$];
  bit history_unknown[32];
  // settled versions before the last write, and that write's request and window end
  tvn_tb_history_version history_before[32][$];
  tvn_tb_request history_writer[32];
  longint history_latest[32];

  int completions[8];
  int tier_ok[7];
  int tier_entered[7];
  int rebuilds_ok;
  int rebuilds_failed;
  int peer_reads;
  int attempts[AttemptMerged+1];
  int max_iterations;
  int bit_flip_ok;
  int pages_compared;
  int bit_flip_solved;
  int bit_flip_failed;
  int soft_decodes;
  int leftovers;
  longint raw_errors;
  longint raw_bits;
  longint data_beats;

  function new(tvn_tb_config cfg, tvn_tb_nand flash, bit tracker_built, bit bit_flip_built = 0,
               bit stats_built = 0);
    this.cfg = cfg;
    this.flash = flash;
    this.tracker_built = tracker_built;
    this.bit_flip_built = bit_flip_built;
    this.stats_built = stats_built;
    clear_counts();
    clear_rebuild_counts();
    clear_stats();
    clear_history();
  endfunction

  function void clear_rebuild_counts();
    foreach (rebuild_low[i]) begin
      rebuild_low[i]  = 0;
      rebuild_high[i] = 0;
    end
  endfunction

  function void bump_rebuild(rebuild_count_e kind, bit certain);
    if (certain) rebuild_low[kind]++;
    rebuild_high[kind]++;
  endfunction

  function void clear_counts();
    foreach (count_low[i]) begin
      count_low[i]  = 0;
      count_high[i] = 0;
    end
  endfunction

  function void clear_stats();
    foreach (stats_low[i]) begin
      stats_low[i]  = 0;
      stats_high[i] = 0;
    end
    decodes_unknown = 0;
  endfunction

  function void clear_history();
    tvn_tb_history_version version;
    for (int d = 0; d < 32; d++) begin
      offset_history[d].delete();
      version = new();
      foreach (version.offsets[i]) version.offsets[i] = 0;
      version.earliest = -1;
      version.latest = -1;
      version.settled = 1;
      offset_history[d].push_back(version);
      history_unknown[d] = 0;
      history_before[d].delete();
      history_writer[d] = null;
      history_latest[d] = -1;
    end
  endfunction

  function void error(string text);
    errors++;
    if (errors <= max_errors) $display("ERROR %0t: %s", $time, text);
    if (max_errors > 0 && errors == max_errors + 1) $display("ERROR further errors not shown");
  endfunction

  function void bump(count_e kind, bit certain);
    if (certain) count_low[kind]++;
    count_high[kind]++;
  endfunction

  function void bump_stats(int word, bit certain);
    if (certain) stats_low[word]++;
    stats_high[word]++;
  endfunction

  function int reads_allowed(tvn_tb_request request);
    return 1 + request.retry_budget;
  endfunction

  // reset ends every request without a completion
  function void on_reset();
    busy.delete();
    owner.delete();
    foreach (all[i])
    if (!all[i].done) begin
      all[i].done   = 1;
      all[i].loose  = 1;
      all[i].status = -1;
    end
    clear_counts();
    clear_rebuild_counts();
    clear_stats();
    clear_history();
  endfunction

  function void on_accept(tvn_tb_request request, longint cycle, longint stalls);
    request.serial = serial++;
    request.accept_cycle = cycle;
    request.stall_at_accept = stalls;
    request.data = new[cfg.k];
    request.tier_now = 0;
    request.tier_index = 0;
    request.tier_size = 1;
    request.outcome_tier = -1;
    request.rebuild_allowed = request.stripe_enable && cfg.rebuild_enabled();
    if (request.stripe_enable) begin
      request.stripe_sample = int'(cfg.stripe_writes[request.stripe_index]);
      request.stripe_raced = cfg.stripe_write_cycle[request.stripe_index] == cycle;
    end
    busy[request.tag] = request;
    by_page[page_key(request.die, request.page_addr, request.cw_index)] = request;
    all.push_back(request);
  endfunction

  function void on_cancel(int tag, longint cycle);
    if (!busy.exists(tag)) begin
      bump(CountIdleCancel, 1);
      return;
    end
    if (busy[tag].cancel_cycle < 0) begin
      busy[tag].cancel_cycle = cycle;
      busy[tag].beats_at_cancel = busy[tag].beats;
    end
  endfunction

  // ladder arithmetic

  function int saturate(int value);
    return value < -128 ? -128 : (value > 127 ? 127 : value);
  endfunction

  function void level_offsets(int page_type, int page_offsets[PageLevelsMax],
                              output int offsets[ReadLevelCount]);
    int levels[$];
    levels = page_levels(page_type);
    foreach (offsets[i]) offsets[i] = 0;
    foreach (levels[i]) offsets[levels[i]-1] = page_offsets[i];
  endfunction

  function void page_offsets_of(int page_type, int offsets[ReadLevelCount],
                                output int page_offsets[PageLevelsMax]);
    int levels[$];
    levels = page_levels(page_type);
    foreach (page_offsets[i]) page_offsets[i] = 0;
    foreach (levels[i]) page_offsets[i] = offsets[levels[i]-1];
  endfunction

  function int sweep_reads(tvn_tb_request request);
    return page_level_count(request.page_type) * cfg.sweep_steps();
  endfunction

  function int tier_reads(tvn_tb_request request, int tier, int remaining);
    case (tier)
      TierRetry: return cfg.retry_count(request.page_type) < remaining ?
          cfg.retry_count(request.page_type) : remaining;
      TierValley: return sweep_reads(request) + 1;
      TierSoft2: return Soft2Reads;
      TierSoft3: return Soft3Reads;
      default: return 1;
    endcase
  endfunction

  function bit tier_fits(tvn_tb_request request, int tier, int remaining);
    if (tier == TierRetry) return tier_reads(request, tier, remaining) > 0;
    if (tier == TierValley && !tracker_built) return 0;
    return tier_reads(request, tier, remaining) <= remaining;
  endfunction

  // the tier the ladder enters when the current one has failed, given the reads sent
  function int next_tier(tvn_tb_request request, int from);
    int remaining;
    remaining = reads_allowed(request) - request.reads.size();
    for (int t = from + 1; t < RebuildTier; t++) if (tier_fits(request, t, remaining)) return t;
    return RebuildTier;
  endfunction

  function void enter_tier(tvn_tb_request request, int tier);
    request.tier_now = tier;
    request.tier_index = 0;
    request.tier_failed = 0;
    request.leftover = 0;
    request.tier_size = tier_reads(request, tier, reads_allowed(request) - request.reads.size());
    tier_entered[tier]++;
    if (tier == TierValley) begin
      request.figures = 0;
      request.valley_valid = 0;
    end
    if (tier == TierSoft2 || tier == TierSoft3) begin
      if (request.valley_valid) request.soft_centre = request.valley;
      else request.soft_centre = request.centre;
      request.counts = new[cfg.n];
      foreach (request.counts[i]) request.counts[i] = 0;
      request.merged = 0;
    end
  endfunction

  function bit multi_read(int tier);
    return tier == TierValley || tier == TierSoft2 || tier == TierSoft3;
  endfunction

  function bit hard_read(tvn_tb_read read);
    return read.tier <= TierRetry || (read.tier == TierValley &&
                                      read.tier_index == sweep_reads(read.request));
  endfunction

  // page offsets of read index of a tier, tier 0 excepted
  function void planned_offsets(tvn_tb_request request, int tier, int index,
                                output int page_offsets[PageLevelsMax]);
    int retry[ReadLevelCount];
    int steps;
    foreach (page_offsets[i]) page_offsets[i] = 0;
    case (tier)
      TierRetry: begin
        cfg.retry_offsets(request.page_type, index, retry);
        page_offsets_of(request.page_type, retry, page_offsets);
      end
      TierValley: begin
        steps = cfg.sweep_steps();
        if (index < sweep_reads(request)) begin
          page_offsets = request.centre;
          page_offsets[index/steps] = saturate(
              request.centre[index/steps] + (index % steps - steps / 2) * cfg.sweep_step());
        end else page_offsets = request.valley;
      end
      TierSoft2, TierSoft3: begin
        for (int l = 0; l < page_level_count(request.page_type); l++)
        page_offsets[l] = saturate(request.soft_centre[l] + (tier == TierSoft2 ?
            (index - 1) * cfg.soft_step(DepthSoft2) : (index - 3) * cfg.soft_step(DepthSoft3)));
      end
      default: ;
    endcase
  endfunction

  // valley rule over the figures of a complete sweep
  function void find_valley(tvn_tb_request request);
    int steps;
    int step;
    int margin;
    int bin_counts[SweepStepsMax];
    int best;
    int lowest;
    int lowest_count;
    steps  = cfg.sweep_steps();
    step   = cfg.sweep_step();
    margin = cfg.sweep_margin();
    foreach (request.valley[l]) request.valley[l] = 0;
    for (int l = 0; l < page_level_count(request.page_type); l++) begin
      for (int i = 0; i + 1 < steps; i++) begin
        bin_counts[i] = request.ones[l][i+1] - request.ones[l][i];
        if (bin_counts[i] < 0) bin_counts[i] = -bin_counts[i];
      end
      best = -1;
      for (int i = 1; i < steps - 2; i++)
      if (bin_counts[i] + margin < bin_counts[i-1] && bin_counts[i] + margin < bin_counts[i+1] &&
          (best < 0 || bin_counts[i] < bin_counts[best]))
        best = i;
      if (best >= 0) begin
        request.valley[l] = saturate(request.centre[l] + (best - steps / 2) * step + step / 2);
        continue;
      end
      lowest = 0;
      lowest_count = 0;
      for (int i = 0; i < steps; i++)
      if (i == 0 || request.weight[l][i] < request.weight[l][lowest]) begin
        lowest = i;
        lowest_count = 1;
      end else if (request.weight[l][i] == request.weight[l][lowest]) lowest_count++;
      request.valley[l] = lowest_count > 1 ? request.centre[l] :
          saturate(request.centre[l] + (lowest - steps / 2) * step);
    end
    request.valley_valid = 1;
  endfunction

  // a version of the die's history may be used when it can have been written before the
  // command and no version certainly written after it was presented before the acceptance
  function bit history_matches(tvn_tb_request request, int offsets[ReadLevelCount],
                               longint cycle);
    int expected[ReadLevelCount];
    int page_offsets[PageLevelsMax];
    bit superseded;
    if (history_unknown[request.die]) return 1;
    foreach (offset_history[request.die][v]) begin
      if (offset_history[request.die][v].earliest > cycle) continue;
      superseded = 0;
      foreach (offset_history[request.die][w])
      if (offset_history[request.die][w].earliest > offset_history[request.die][v].latest &&
          offset_history[request.die][w].latest < request.accept_cycle)
        superseded = 1;
      if (superseded) continue;
      page_offsets_of(request.page_type, offset_history[request.die][v].offsets, page_offsets);
      level_offsets(request.page_type, page_offsets, expected);
      if (same_offsets(expected, offsets)) return 1;
    end
    return 0;
  endfunction

  function tvn_tb_history_version history_after(tvn_tb_history_version base,
                                                tvn_tb_request request, longint earliest,
                                                longint latest);
    tvn_tb_history_version version;
    int levels[$];
    version = new();
    version.offsets = base.offsets;
    version.writer = request;
    levels = page_levels(request.page_type);
    foreach (levels[i]) version.offsets[levels[i]-1] = request.delivered[i];
    version.earliest = earliest;
    version.latest = latest;
    return version;
  endfunction

  function void push_settled(int die, tvn_tb_history_version version);
    foreach (offset_history[die][v])
    if (offset_history[die][v].settled &&
        same_offsets(offset_history[die][v].offsets, version.offsets))
      return;
    version.settled = 1;
    offset_history[die].push_back(version);
  endfunction

  // Two writes of one die close together may land in either order, so both orders are kept.
  // Every later write is then applied to each settled version, because either order can
  // have been the one that happened.
  function void write_history(tvn_tb_request request, longint cycle);
    tvn_tb_history_version ends[$];
    tvn_tb_history_version swapped;
    longint earliest;
    int die;
    if (!tracker_built) return;
    die = request.die;
    earliest = request.outcome_read.last_cycle;
    foreach (offset_history[die][v])
    if (offset_history[die][v].settled) begin
      ends.push_back(offset_history[die][v]);
      offset_history[die][v].settled = 0;
    end

    // this write after the last one
    foreach (ends[e]) push_settled(die, history_after(ends[e], request, earliest, cycle));

    // this write ahead of the last one
    if (history_writer[die] != null && history_latest[die] >= earliest)
      foreach (history_before[die][b]) begin
        swapped = history_after(history_before[die][b], request, earliest, cycle);
        offset_history[die].push_back(swapped);
        push_settled(die, history_after(swapped, history_writer[die], earliest, cycle));
      end

    history_before[die] = ends;
    history_writer[die] = request;
    history_latest[die] = cycle;
  endfunction

  function bit same_offsets(int left[ReadLevelCount], int right[ReadLevelCount]);
    foreach (left[i]) if (left[i] != right[i]) return 0;
    return 1;
  endfunction

  function string offsets_text(int offsets[ReadLevelCount]);
    string text;
    text = "";
    foreach (offsets[i]) text = {text, $sformatf("%0s%0d", i == 0 ? "" : " ", offsets[i])};
    return text;
  endfunction

  // parity rebuild

  // no ladder tier is left, so the request rebuilds or ends uncorrectable
  function bit ladder_ended(tvn_tb_request request);
    return !request.loose && request.outcome == null && request.tier_failed &&
        next_tier(request, request.tier_now) == RebuildTier;
  endfunction

  function tvn_tb_request peer_view(tvn_tb_request request, int die, int page_addr);
    tvn_tb_request view;
    view = new();
    view.serial = request.serial;
    view.tag = request.tag;
    view.die = die;
    view.page_addr = page_addr;
    view.cw_index = request.cw_index;
    view.page_type = request.page_type;
    view.wl_group = request.wl_group;
    view.accept_cycle = request.accept_cycle;
    view.page = flash.exists(die, page_addr, request.cw_index) ?
        flash.lookup(die, page_addr, request.cw_index) : null;
    return view;
  endfunction

  // members and peers of the request's descriptor as the registers hold it now
  function tvn_tb_rebuild plan_rebuild(tvn_tb_request request);
    tvn_tb_rebuild rebuild;
    tvn_tb_peer peer;
    int d;
    rebuild = new();
    d = request.stripe_index;
    rebuild.descriptor = d;
    rebuild.members = int'(cfg.stripe_members[d]);
    rebuild.retries = cfg.peer_retry_count(request.page_type);
    rebuild.entry_mismatch = !cfg.stripe_valid(d) ||
        int'(cfg.stripe_writes[d]) != request.stripe_sample;
    if (!cfg.stripe_valid(d)) return rebuild;
    for (int m = 0; m < rebuild.members; m++) begin
      if (cfg.member_lost(d, m, request.die, request.page_addr)) begin
        rebuild.lost.push_back(m);
        continue;
      end
      peer = new();
      peer.member = m;
      peer.view = peer_view(request, cfg.member_die(d, m), cfg.member_page(d, m, request.page_addr));
      rebuild.peers.push_back(peer);
    end
    return rebuild;
  endfunction

  function tvn_tb_peer peer_for(tvn_tb_rebuild rebuild, tvn_tb_read read);
    foreach (rebuild.peers[p])
    if (rebuild.peers[p].view.die == read.die && rebuild.peers[p].view.page_addr == read.page_addr &&
        rebuild.peers[p].view.cw_index == read.cw_index)
      return rebuild.peers[p];
    return null;
  endfunction

  // A read of a page that is no running ladder's own goes to a rebuild that names the
  // page as a peer, preferably one whose peer is waiting for a read. Two rebuilds of one
  // stripe read the same pages, which then give the same bits whichever is charged.
  function tvn_tb_request peer_owner(tvn_tb_read read, output tvn_tb_rebuild found_rebuild);
    tvn_tb_request found;
    tvn_tb_request request;
    tvn_tb_rebuild rebuild;
    tvn_tb_peer peer;
    int best;
    int score;
    found = null;
    found_rebuild = null;
    best = 0;
    foreach (all[i]) begin
      request = all[i];
      if (request.loose || !request.rebuild_allowed) continue;
      if (request.rebuild == null && (request.done || !ladder_ended(request))) continue;
      if (request.done && !(request.status inside {StatusTimeout, StatusCancelled})) continue;
      rebuild = request.rebuild != null ? request.rebuild : plan_rebuild(request);
      peer = peer_for(rebuild, read);
      if (peer == null) continue;
      score = 1;
      if (!request.done && !rebuild.ended() && !peer.passed && !peer.failed &&
          (peer.reads.size() == 0 || peer.reads[$].attempt != null))
        score = 2;
      if (score > best) begin
        best = score;
        found = request;
        found_rebuild = rebuild;
      end
    end
    return found;
  endfunction

  function longint formed_after(tvn_tb_request request);
    longint cycle;
    if (request.peer_reads.size() > 0) return request.peer_reads[$].present_cycle;
    cycle = request.accept_cycle;
    foreach (request.reads[i]) if (request.reads[i].last_cycle > cycle) cycle = request.reads[i].last_cycle;
    return cycle;
  endfunction

  function int peers_in_flight(tvn_tb_request request);
    int count;
    count = 0;
    foreach (request.peer_reads[i])
    if (request.peer_reads[i].last_cycle < 0 && !request.peer_reads[i].discarded) count++;
    return count;
  endfunction

  // first reads in member order at the peer die's history, then one retry-table entry after
  // each failed attempt, at most 1 + R reads a peer and 8 outstanding
  function void on_peer_command(tvn_tb_request request, tvn_tb_rebuild rebuild,
                                tvn_tb_read read);
    tvn_tb_peer peer;
    tvn_tb_read previous;
    int expected[ReadLevelCount];
    int page_offsets[PageLevelsMax];
    if (request.rebuild == null) begin
      request.rebuild = rebuild;
      tier_entered[RebuildTier]++;
    end
    peer = peer_for(rebuild, read);
    read.request = request;
    read.peer = peer;
    read.tier = RebuildTier;
    read.tier_index = peer.reads.size();
    read.index = request.reads.size() + request.peer_reads.size();
    peer_reads++;

    if (request.done && request.status inside {StatusOk, StatusErased, StatusUncorrectable})
      error($sformatf("%s sent a read of member %0d after it completed", request.name(),
                      peer.member));
    if (rebuild.entry_mismatch && !request.stripe_raced)
      error($sformatf(
            "%s read member %0d, but descriptor %0d %s since acceptance, a mismatch at entry",
            request.name(),
            peer.member,
            rebuild.descriptor,
            cfg.stripe_valid(rebuild.descriptor) ? "was written" : "is not valid"
            ));
    if (read.page_type != request.page_type)
      error($sformatf("%s read member %0d at page type %0d", request.name(), peer.member,
                      read.page_type));
    if (peers_in_flight(request) >= PeerReadsInFlightMax)
      error($sformatf("%s sent a ninth peer read while eight were outstanding", request.name()));

    if (read.tier_index == 0) begin
      if (rebuild.first_reads >= rebuild.peers.size() || rebuild.peers[rebuild.first_reads] != peer)
        error($sformatf(
              "%s read member %0d first, out of member order (%0d first reads sent before)",
              request.name(),
              peer.member,
              rebuild.first_reads
              ));
      rebuild.first_reads++;
      // The history as it stands when the read is formed, which lies between the request's
      // previous flash command or last own burst and this command. A write landing in
      // between may or may not be seen.
      peer.view.accept_cycle = formed_after(request);
      if (!history_matches(peer.view, read.offsets, read.present_cycle)) begin
        page_offsets_of(request.page_type, offset_history[peer.view.die][$].offsets,
                        page_offsets);
        level_offsets(request.page_type, page_offsets, expected);
        error($sformatf(
              "%s first read of member %0d at offsets %s in cycle %0d, expected die %0d history %s (written %0d to %0d, read formed after %0d)",
              request.name(), peer.member, offsets_text(read.offsets), read.present_cycle,
              peer.view.die, offsets_text(expected), offset_history[peer.view.die][$].earliest,
              offset_history[peer.view.die][$].latest, peer.view.accept_cycle));
      end
    end else begin
      previous = peer.reads[$];
      if (previous.attempt == null)
        error($sformatf("%s sent read %0d of member %0d before read %0d returned", request.name(),
                        read.tier_index + 1, peer.member, read.tier_index));
      else if (previous.attempt.terminal())
        error($sformatf("%s sent read %0d of member %0d after its read %0d ended with %s",
                        request.name(), read.tier_index + 1, peer.member, read.tier_index,
                        previous.attempt.kind.name()));
      if (read.tier_index > rebuild.retries)
        error($sformatf("%s sent read %0d of member %0d, at most 1 + %0d allowed", request.name(),
                        read.tier_index + 1, peer.member, rebuild.retries));
      cfg.retry_offsets(request.page_type, read.tier_index > 8 ? 7 : read.tier_index - 1,
                        expected);
      if (!same_offsets(expected, read.offsets))
        error($sformatf("%s read %0d of member %0d at offsets %s, expected retry entry %0d %s",
                        request.name(), read.tier_index + 1, peer.member,
                        offsets_text(read.offsets), read.tier_index - 1, offsets_text(expected)));
    end
    peer.reads.push_back(read);
    request.peer_reads.push_back(read);
  endfunction

  function void end_rebuild(tvn_tb_request request, rebuild_result_e result, longint cycle);
    request.rebuild.result = result;
    request.rebuild.end_cycle = cycle;
    foreach (request.peer_reads[i])
    if (request.peer_reads[i].last_cycle < 0) request.peer_reads[i].discarded = 1;
  endfunction

  // once every peer has passed, the lost count and then the rebuilt word's CRC decide
  function void rebuild_word(tvn_tb_request request, longint cycle);
    tvn_tb_rebuild rebuild;
    bits_t words[$];
    rebuild = request.rebuild;
    foreach (rebuild.peers[p]) if (!rebuild.peers[p].passed) return;
    if (rebuild.lost.size() != 1) begin
      end_rebuild(request, RebuildMismatch, cycle);
      return;
    end
    foreach (rebuild.peers[p]) words.push_back(rebuild.peers[p].info);
    model_rebuild(words, rebuild.peers.size(), cfg.k, rebuild.word);
    end_rebuild(request, crc_passes(rebuild.word) ? RebuildOk : RebuildCrcFail, cycle);
  endfunction

  // each peer burst is a hard read of the peer's own page
  function void on_peer_burst(tvn_tb_read read, tvn_tb_read sent, bits_t bits, bit fault,
                              int length_delta, longint cycle);
    tvn_tb_request request;
    tvn_tb_rebuild rebuild;
    tvn_tb_peer peer;
    bit current;
    bit active;
    request = read.request;
    rebuild = request.rebuild;
    peer = read.peer;
    if (sent != read) request.loose = 1;
    if (request.loose) decodes_unknown = 1;
    current = !read.discarded && !rebuild.ended() && !request.done && !peer.passed && !peer.failed;
    if (!current) begin
      read.discarded = 1;
      decodes_unknown = 1;
    end
    active = counts_exact && current && request.cancel_cycle < 0 &&
        cycle < request.accept_cycle + cfg.fire_delay(request.budget_code);

    read.attempt = evaluate(peer.view, bits, fault, length_delta != 0);
    read.attempt.trigger_cycle = cycle;
    read.attempt.tier = RebuildTier;
    read.attempt.tier_index = read.tier_index;
    attempts[read.attempt.kind]++;
    if (length_delta != 0) bump(CountBadLength, active);
    if (fault) bump(CountReadFault, active);
    if (read.attempt.kind == AttemptCrcFail) begin
      bump(CountMiscorrection, active);
      read.attempt.miscorrection_counted = active;
    end
    if (!current || request.loose) return;
    if (read.attempt.bf_ran || read.attempt.ms_ran) request.decodes.push_back(read.attempt);

    if (read.attempt.success()) begin
      peer.passed = 1;
      peer.info = read.attempt.data;
      rebuild_word(request, cycle);
    end else if (read.attempt.kind == AttemptErased) begin
      peer.failed = 1;
      end_rebuild(request, RebuildPeerErased, cycle);
    end else if (peer.reads.size() >= 1 + rebuild.retries) begin
      peer.failed = 1;
      end_rebuild(request, RebuildPeerFailed, cycle);
    end
  endfunction

  function int total_reads(tvn_tb_request request);
    int total;
    total = request.reads.size() + request.peer_reads.size();
    return total > 127 ? 127 : total;
  endfunction

  // a peer read allocated in the cycle a rebuild's failure is decided may go uncounted
  function bit reads_used_ok(tvn_tb_request request);
    tvn_tb_rebuild rebuild;
    rebuild = request.rebuild;
    if (request.reads_used == total_reads(request)) return 1;
    return rebuild != null && rebuild.ended() && rebuild.result != RebuildOk &&
        request.peer_reads.size() > 0 && request.peer_reads[$].present_cycle >= rebuild.end_cycle &&
        request.reads_used + 1 == total_reads(request) && total_reads(request) < 127;
  endfunction

  // outcome of a request whose ladder ended with rebuild allowed and completed OK or
  // uncorrectable, and the rebuild counters it moves
  function void check_rebuild(tvn_tb_request request);
    tvn_tb_rebuild rebuild;
    if (request.rebuild == null) request.rebuild = plan_rebuild(request);
    rebuild = request.rebuild;
    if (!rebuild.ended() && !rebuild.entry_mismatch) rebuild_word(request, request.complete_cycle);
    bump_rebuild(CountRebuildStart, 1);

    if (request.status == StatusOk) begin
      if (request.tier != RebuildTier)
        error($sformatf("%s OK at tier %0d after its ladder ended, expected %0d", request.name(),
                        request.tier, RebuildTier));
      if (rebuild.result != RebuildOk)
        error($sformatf("%s rebuilt OK, the reference rebuild ended %s (%s)", request.name(),
                        rebuild.result.name(), rebuild_history(request)));
      else if (request.beats == cfg.k / 128 && !same_bits(request.data, rebuild.word))
        error($sformatf("%s data differs from the XOR of its peers", request.name()));
      if (request.iterations != 0 || request.corrected != 0)
        error($sformatf("%s rebuilt with iterations %0d corrected %0d, expected zero",
                        request.name(), request.iterations, request.corrected));
      bump_rebuild(CountRebuildDone, 1);
      tier_ok[RebuildTier]++;
      rebuilds_ok++;
      return;
    end

    rebuilds_failed++;
    bump_rebuild(CountRebuildFail, 1);
    // a peer CRC failure is certain to be counted only when a retry of that peer followed
    foreach (request.peer_reads[i])
    if (request.peer_reads[i].attempt != null &&
        request.peer_reads[i].attempt.miscorrection_counted &&
        request.peer_reads[i].peer.reads.size() <= request.peer_reads[i].tier_index + 1 &&
        request.peer_reads[i].last_cycle != request.rebuild.end_cycle) begin
      count_low[CountMiscorrection]--;
      request.peer_reads[i].attempt.miscorrection_counted = 0;
    end
    if (request.stripe_raced && request.peer_reads.size() == 0) begin
      bump_rebuild(CountStripeMismatch, 0);
      if (rebuild.result == RebuildCrcFail) bump_rebuild(CountRebuildCrc, 0);
      return;
    end
    if (rebuild.entry_mismatch && !request.stripe_raced) begin
      bump_rebuild(CountStripeMismatch, 1);
      return;
    end
    case (rebuild.result)
      RebuildOk:
      error($sformatf("%s uncorrectable, the reference rebuild passed its CRC (%s)",
                      request.name(), rebuild_history(request)));
      RebuildCrcFail: bump_rebuild(CountRebuildCrc, 1);
      RebuildMismatch: bump_rebuild(CountStripeMismatch, 1);
      RebuildPeerErased, RebuildPeerFailed:
      if (rebuild.lost.size() != 1) bump_rebuild(CountStripeMismatch, 0);
      default: begin
        if (rebuild.lost.size() == 1)
          error($sformatf("%s uncorrectable before its rebuild ended (%s)", request.name(),
                          rebuild_history(request)));
        else bump_rebuild(CountStripeMismatch, 1);
      end
    endcase
  endfunction

  function string rebuild_history(tvn_tb_request request);
    string text;
    tvn_tb_rebuild rebuild;
    rebuild = request.rebuild;
    if (rebuild == null) return "no rebuild";
    text = $sformatf("descriptor %0d, %0d members, %0d lost, R %0d, %s", rebuild.descriptor,
                     rebuild.members, rebuild.lost.size(), rebuild.retries, rebuild.result.name());
    if (rebuild.entry_mismatch) text = {text, ", mismatch at entry"};
    foreach (rebuild.peers[p]) begin
      text = {text, $sformatf(", member %0d die %0d page 0x%0h:", rebuild.peers[p].member,
                              rebuild.peers[p].view.die, rebuild.peers[p].view.page_addr)};
      foreach (rebuild.peers[p].reads[r])
      text = {
        text,
        $sformatf(
            " %s",
            rebuild.peers[p].reads[r].attempt == null ? "pending" :
                rebuild.peers[p].reads[r].attempt.kind.name()
        )
      };
    end
    return text;
  endfunction

  // the reference ladder places every flash command in its tier and checks its offsets
  function void on_flash_command(tvn_tb_read read);
    tvn_tb_request request;
    tvn_tb_request rebuilding;
    tvn_tb_rebuild rebuild;
    tvn_tb_read previous;
    int expected[ReadLevelCount];
    int page_offsets[PageLevelsMax];
    int in_flight;
    int tier;
    longint key;

    key = page_key(read.die, read.page_addr, read.cw_index);
    if (owner.exists(read.read_id))
      error($sformatf("read ID %0d sent again before its burst returned", read.read_id));
    owner[read.read_id] = read;
    if (!by_page.exists(key) || by_page[key].done || ladder_ended(by_page[key])) begin
      rebuilding = peer_owner(read, rebuild);
      if (rebuilding != null) begin
        on_peer_command(rebuilding, rebuild, read);
        return;
      end
    end
    if (!by_page.exists(key)) begin
      error($sformatf(
            "flash command for die %0d page 0x%0h cw %0d, which no request names",
            read.die,
            read.page_addr,
            read.cw_index
            ));
      return;
    end
    request = by_page[key];
    read.request = request;
    read.index = request.reads.size();
    if (request.loose) begin
      request.reads.push_back(read);
      return;
    end

    if (read.page_type != request.page_type)
      error($sformatf("%s read with page type %0d", request.name(), read.page_type));
    if (read.index >= reads_allowed(request))
      error($sformatf(
            "%s sent read %0d, only %0d allowed", request.name(), read.index + 1, reads_allowed(
            request)));

    // a read of a failed tier that was already on its way, then the tier's next read, then
    // the next tier that fits
    previous = read.index > 0 ? request.reads[read.index-1] : null;
    if (read.index == 0) begin
      read.tier = TierHard;
      read.tier_index = 0;
      tier_entered[TierHard]++;
      request.tier_index = 1;
    end else begin
      planned_offsets(request, request.tier_now, request.tier_index, page_offsets);
      level_offsets(request.page_type, page_offsets, expected);
      if (multi_read(request.tier_now) && request.tier_failed && request.leftover > 0 &&
          request.tier_index < request.tier_size && same_offsets(expected, read.offsets)) begin
        read.discarded = 1;
        request.leftover--;
        leftovers++;
      end else if (!request.tier_failed && request.tier_index < request.tier_size &&
                   !(request.tier_now == TierValley && request.tier_index == sweep_reads(request) &&
                     !request.valley_valid)) begin
        if (multi_read(request.tier_now)) begin
          in_flight = 0;
          foreach (request.reads[i])
          if (request.reads[i].tier == request.tier_now && request.reads[i].last_cycle < 0 &&
              !request.reads[i].discarded)
            in_flight++;
          if (in_flight >= ReadsInFlightMax)
            error($sformatf(
                  "%s sent a ninth read of tier %0d while eight were outstanding",
                  request.name(),
                  request.tier_now
                  ));
        end
      end else begin
        if (request.tier_now == TierValley && !request.tier_failed && !request.valley_valid &&
            request.tier_index == sweep_reads(request))
          error($sformatf("%s sent read %0d before its sweep was complete", request.name(),
                          read.index + 1));
        else if (!request.tier_failed)
          error($sformatf("%s sent read %0d before tier %0d had failed", request.name(),
                          read.index + 1, request.tier_now));
        tier = next_tier(request, request.tier_now);
        if (tier == RebuildTier)
          error($sformatf("%s sent read %0d after its ladder ran out", request.name(),
                          read.index + 1));
        else enter_tier(request, tier);
        planned_offsets(request, request.tier_now, 0, page_offsets);
        level_offsets(request.page_type, page_offsets, expected);
      end
      read.tier = request.tier_now;
      read.tier_index = request.tier_index;
      request.tier_index++;
    end
    request.reads.push_back(read);

    if (request.done && request.status inside {StatusOk, StatusErased, StatusUncorrectable} &&
        !read.discarded)
      error($sformatf("%s sent a read after it completed", request.name()));
    if (hard_read(read) && previous != null && !read.discarded && previous.tier == read.tier) begin
      if (previous.attempt == null)
        error($sformatf("%s sent read %0d before read %0d returned", request.name(),
                        read.index + 1, read.index));
      else if (previous.attempt.terminal())
        error($sformatf("%s sent read %0d after attempt %0d ended the request", request.name(),
                        read.index + 1, read.index));
    end

    if (read.index == 0) begin
      if (!history_matches(request, read.offsets, read.present_cycle)) begin
        page_offsets_of(request.page_type, offset_history[request.die][$].offsets, page_offsets);
        level_offsets(request.page_type, page_offsets, expected);
        error($sformatf("%s tier 0 offsets %s, expected the die history %s", request.name(),
                        offsets_text(read.offsets), offsets_text(expected)));
      end
      page_offsets_of(request.page_type, read.offsets, request.centre);
    end else if (!same_offsets(expected, read.offsets))
      error($sformatf(
            "%s read %0d (tier %0d read %0d) offsets %s, expected %s",
            request.name(),
            read.index + 1,
            read.tier,
            read.tier_index,
            offsets_text(read.offsets),
            offsets_text(expected)
            ));
  endfunction

  function tvn_tb_attempt evaluate(tvn_tb_request request, bits_t bits, bit fault, bit bad_length);
    tvn_tb_attempt attempt;
    bits_t llr;
    bits_t decision;
    int iterations;
    int corrected;
    int success;

    attempt = new();
    if (fault) begin
      attempt.kind = AttemptFault;
      return attempt;
    end
    if (bad_length) begin
      attempt.kind = AttemptBadLength;
      return attempt;
    end

    attempt.zero_count = model_zero_count(bits);
    if (attempt.zero_count != count_zeros(bits))
      error($sformatf("model zero count %0d differs from %0d", attempt.zero_count, count_zeros(bits)
            ));
    if (request.page != null) attempt.raw_errors = flash.errors(request.page, bits);
    if (attempt.zero_count <= int'(cfg.erased_threshold)) begin
      attempt.kind = AttemptErased;
      return attempt;
    end

    attempt.syndrome_weight = model_syndrome_weight(bits);
    if (attempt.syndrome_weight == 0) begin
      attempt.data = information(bits, request);
      attempt.kind = crc_passes(attempt.data) ? AttemptBypass : AttemptCrcFail;
      return attempt;
    end

    // a bit-flipping success is final for this read, and a CRC failure on it moves the ladder on
    if (bit_flip_built) begin
      int passes;
      bit solved;
      success = model_bf_decode(bits, cfg.bf_pass_cap(), decision, passes, solved);
      attempt.bf_ran = 1;
      attempt.bf_passes = passes;
      if (success != 0) begin
        attempt.bit_flip = 1;
        attempt.solved = solved;
        attempt.iterations = passes;
        attempt.corrected = 0;
        foreach (bits[i]) if (decision[i] != bits[i]) attempt.corrected++;
        attempt.data = information(decision, request);
        attempt.kind = crc_passes(attempt.data) ? AttemptDecoded : AttemptCrcFail;
        return attempt;
      end
      bit_flip_failed++;
    end

    llr = new[cfg.n];
    foreach (bits[i])
    llr[i] = byte'(cfg.llr(request.page_type, request.wl_group, DepthHard, int'(bits[i])));
    return decode(request, llr, DepthHard, attempt);
  endfunction

  function tvn_tb_attempt decode(tvn_tb_request request, bits_t llr, int depth,
                                 tvn_tb_attempt attempt);
    bits_t decision;
    int iterations;
    int corrected;
    int success;
    success = model_ms_decode(llr, cfg.beta(), cfg.iter_limit(depth), decision, iterations,
                              corrected);
    attempt.depth = depth;
    attempt.ms_ran = 1;
    attempt.ms_iterations = iterations;
    attempt.iterations = iterations;
    attempt.corrected = corrected;
    if (success == 0) begin
      attempt.kind = AttemptDecodeFail;
      return attempt;
    end
    attempt.data = information(decision, request);
    attempt.kind = crc_passes(attempt.data) ? AttemptDecoded : AttemptCrcFail;
    return attempt;
  endfunction

  // counts of a soft tier through the LLR table of its depth
  function tvn_tb_attempt evaluate_soft(tvn_tb_request request, int depth);
    tvn_tb_attempt attempt;
    bits_t llr;
    attempt = new();
    llr = new[cfg.n];
    foreach (llr[i])
    llr[i] = byte'(cfg.llr(request.page_type, request.wl_group, depth, int'(request.counts[i])));
    soft_decodes++;
    return decode(request, llr, depth, attempt);
  endfunction

  function bits_t information(bits_t codeword, tvn_tb_request request);
    bits_t data;
    data = new[cfg.k];
    foreach (data[i]) data[i] = codeword[i];
    scramble(seed_of(request.die, request.page_addr, request.cw_index), data);
    return data;
  endfunction

  function void finish_tier(tvn_tb_request request, tvn_tb_read read, tvn_tb_attempt attempt);
    if (attempt.terminal()) begin
      request.outcome = attempt;
      request.outcome_read = read;
      request.outcome_tier = read.tier;
      if (read.tier == TierSoft2 || read.tier == TierSoft3) request.delivered = request.soft_centre;
      else page_offsets_of(request.page_type, read.offsets, request.delivered);
    end else if (multi_read(read.tier)) begin
      request.tier_failed = 1;
      request.leftover = LeftoverMax;
    end else if (read.tier_index + 1 >= request.tier_size) request.tier_failed = 1;
  endfunction

  // the burst is charged to the read that holds its ID at the last beat
  function void on_burst(int read_id, tvn_tb_read sent, bits_t bits, bit fault, int length_delta,
                         longint cycle);
    tvn_tb_read read;
    tvn_tb_request request;
    tvn_tb_attempt attempt;
    bit active;
    bit current;

    if (!owner.exists(read_id)) begin
      bump(CountUnknownId, counts_exact);
      return;
    end
    read = owner[read_id];
    owner.delete(read_id);
    read.last_cycle = cycle;
    request = read.request;
    if (request == null) return;
    if (read.peer != null) begin
      on_peer_burst(read, sent, bits, fault, length_delta, cycle);
      return;
    end
    if (sent != read) request.loose = 1;
    if (request.loose) decodes_unknown = 1;
    current = !read.discarded && read.tier == request.tier_now && !request.tier_failed &&
        request.outcome == null;
    if (!current) read.discarded = 1;
    active = counts_exact && !request.done && request.cancel_cycle < 0 &&
        cycle < request.accept_cycle + cfg.fire_delay(request.budget_code) && current;

    // sweep and soft reads give figures or counts, hard reads an attempt
    if (fault || length_delta != 0 || (hard_read(read) && (current || request.loose))) begin
      read.attempt = evaluate(request, bits, fault, length_delta != 0);
      read.attempt.trigger_cycle = cycle;
      read.attempt.tier = read.tier;
      read.attempt.tier_index = read.tier_index;
    end else begin
      read.attempt = new();
      read.attempt.kind = read.tier == TierValley ? AttemptSwept :
          (read.tier >= TierSoft2 ? AttemptMerged : AttemptDecodeFail);
      read.attempt.zero_count = count_zeros(bits);
      if (request.page != null) read.attempt.raw_errors = flash.errors(request.page, bits);
    end
    attempts[read.attempt.kind]++;
    if (!fault && length_delta == 0 && request.page != null && request.page.cells == CellsNormal &&
        hard_read(read)) begin
      raw_errors += read.attempt.raw_errors;
      raw_bits += cfg.n;
    end
    if (length_delta != 0) bump(CountBadLength, active);
    if (fault) bump(CountReadFault, active);
    if (read.attempt.kind == AttemptCrcFail) begin
      bump(CountMiscorrection, active);
      read.attempt.miscorrection_counted = active;
    end
    if (!current || request.loose) return;
    if (read.attempt.bf_ran || read.attempt.ms_ran) request.decodes.push_back(read.attempt);

    if (hard_read(read) || fault || length_delta != 0) begin
      finish_tier(request, read, read.attempt);
      return;
    end
    if (read.tier == TierValley) begin
      read.attempt.ones_count = cfg.n - read.attempt.zero_count;
      read.attempt.syndrome_weight = model_syndrome_weight(bits);
      request.ones[read.tier_index/cfg.sweep_steps()][read.tier_index%cfg.sweep_steps()] =
          read.attempt.ones_count;
      request.weight[read.tier_index/cfg.sweep_steps()][read.tier_index%cfg.sweep_steps()] =
          read.attempt.syndrome_weight;
      request.figures++;
      if (request.figures == sweep_reads(request)) find_valley(request);
      return;
    end
    foreach (bits[i]) request.counts[i] += bits[i];
    request.merged++;
    if (request.merged == request.tier_size) begin
      attempt = evaluate_soft(request, read.tier == TierSoft2 ? DepthSoft2 : DepthSoft3);
      attempt.trigger_cycle = cycle;
      attempt.tier = read.tier;
      attempt.tier_index = read.tier_index;
      attempts[attempt.kind]++;
      request.decodes.push_back(attempt);
      if (attempt.kind == AttemptCrcFail) begin
        bump(CountMiscorrection, active);
        attempt.miscorrection_counted = active;
      end
      finish_tier(request, read, attempt);
    end
  endfunction

  function void on_output(int tag, bit [127:0] data, bit last, longint cycle);
    tvn_tb_request request;
    if (!busy.exists(tag)) begin
      error($sformatf("output beat for idle tag %0d", tag));
      return;
    end
    request = busy[tag];
    if (request.first_beat_cycle < 0) request.first_beat_cycle = cycle;
    if (request.beats >= cfg.k / 128) begin
      error($sformatf("%s sent more than %0d output beats", request.name(), cfg.k / 128));
      return;
    end
    for (int i = 0; i < 128; i++) request.data[128*request.beats+i] = byte'(data[i]);
    request.beats++;
    data_beats++;
    if (last != (request.beats == cfg.k / 128))
      error($sformatf("%s TLAST %0d on output beat %0d", request.name(), last, request.beats - 1));
  endfunction

  function void on_completion(bit [63:0] word, longint presented, longint cycle, longint stalls);
    tvn_tb_request request;
    request = check_completion(word, presented, cycle, stalls);
    if (release_memory && request != null && request.status <= StatusErased) free_request(request);
  endfunction

  // long runs drop the cells and data of finished requests
  function void free_request(tvn_tb_request request);
    if (request.page != null) begin
      request.page.threshold.delete();
      request.page.state.delete();
      request.page.codeword.delete();
      request.page.info.delete();
      flash.pages.delete(page_key(request.die, request.page_addr, request.cw_index));
    end
    request.data.delete();
    request.counts.delete();
    foreach (request.reads[i])
    if (request.reads[i].attempt != null) request.reads[i].attempt.data.delete();
    foreach (request.decodes[i]) request.decodes[i].data.delete();
  endfunction

  function longint kill_cycle(tvn_tb_request request);
    longint fire;
    fire = request.accept_cycle + cfg.fire_delay(request.budget_code);
    return request.cancel_cycle >= 0 && request.cancel_cycle < fire ? request.cancel_cycle : fire;
  endfunction

  // A decode of a killed request is counted when a later read shows that it ended before the
  // kill, and never when the kill came before it could end. Between the two either is allowed.
  function int killed_decode_counted(tvn_tb_request request, tvn_tb_attempt attempt, bit min_sum);
    longint kill;
    longint earliest;
    kill = kill_cycle(request);
    if (attempt.trigger_cycle < 0) return -1;
    earliest = attempt.trigger_cycle;
    if (min_sum)
      earliest += LoadCyclesMin + longint'(attempt.ms_iterations - 1) * IterationCyclesMin;
    if (kill + KillReach < earliest) return 0;
    foreach (request.reads[i])
    if (request.reads[i].present_cycle < kill && !request.reads[i].discarded &&
        (request.reads[i].tier > attempt.tier || (request.reads[i].tier == attempt.tier &&
                                                  !multi_read(attempt.tier) &&
                                                  request.reads[i].tier_index > attempt.tier_index)))
      return 1;
    return -1;
  endfunction

  function void count_decode(tvn_tb_request request, tvn_tb_attempt attempt, bit min_sum,
                             int word, bit exact);
    int counted;
    counted = -1;
    if (exact) counted = 1;
    else if (!request.loose && request.status inside {StatusTimeout, StatusCancelled})
      counted = killed_decode_counted(request, attempt, min_sum);
    if (counted != 0) bump_stats(word, counted == 1);
  endfunction

  // completions count at once, decodes of a request that was not cancelled or timed out too
  function void count_stats(tvn_tb_request request, bit certain);
    bit exact;
    exact = certain && request.status inside {StatusOk, StatusErased, StatusUncorrectable} &&
        !request.loose;
    if (request.tier >= 0 && request.tier <= UncorrectableTier)
      bump_stats(StatsTier + request.tier, certain);
    if (request.status >= 0 && request.status < 5) bump_stats(StatsStatus + request.status, certain);
    bump_stats(StatsDie + request.die, certain);
    // a failed rebuild may drop a peer decode still running when it ends
    foreach (request.decodes[i]) begin
      bit decode_exact;
      decode_exact = exact && (request.decodes[i].tier != RebuildTier ||
                               request.status == StatusOk);
      if (request.decodes[i].bf_ran)
        count_decode(request, request.decodes[i], 0, StatsPasses + request.decodes[i].bf_passes,
                     decode_exact);
      if (request.decodes[i].ms_ran)
        count_decode(request, request.decodes[i], 1,
                     StatsIterations + request.decodes[i].ms_iterations, decode_exact);
    end
    request.stats_counted = 1;
  endfunction

  // A CRC failure is counted when the output unit checks the data, which a kill after the
  // burst can prevent, so it stays certain only when a later read shows the check was made.
  function void uncount_miscorrections(tvn_tb_request request);
    tvn_tb_attempt attempt;
    tvn_tb_read reads[$];
    reads = {request.reads, request.peer_reads};
    foreach (reads[i]) begin
      attempt = reads[i].attempt;
      if (attempt != null && attempt.miscorrection_counted &&
          killed_decode_counted(request, attempt, 0) != 1) begin
        count_low[CountMiscorrection]--;
        attempt.miscorrection_counted = 0;
      end
    end
    foreach (request.decodes[i]) begin
      attempt = request.decodes[i];
      if (attempt.miscorrection_counted && killed_decode_counted(request, attempt, 0) != 1) begin
        count_low[CountMiscorrection]--;
        attempt.miscorrection_counted = 0;
      end
    end
  endfunction

  function int allowed_tier_high(tvn_tb_request request);
    if (!request.tier_failed) return request.tier_now;
    if (next_tier(request, request.tier_now) != RebuildTier)
      return next_tier(request, request.tier_now);
    if (!request.rebuild_allowed) return UncorrectableTier;
    if (request.rebuild != null && request.rebuild.ended() && request.rebuild.result != RebuildOk)
      return UncorrectableTier;
    return RebuildTier;
  endfunction

  function tvn_tb_request check_completion(bit [63:0] word, longint presented, longint cycle,
                                           longint stalls);
    tvn_tb_request request;
    tvn_tb_attempt outcome;
    int tag;
    longint limit;
    longint fire;
    longint decisive;
    int low;
    int cap;

    tag = int'(word[4:0]);
    if (word[7:5] != 0 || word[11] || word[15] || word[23:22] != 0 || word[31] || word[63:48] != 0)
      error($sformatf("completion 0x%016h has reserved bits set", word));
    if (!busy.exists(tag)) begin
      error($sformatf("completion 0x%016h for tag %0d, which has no request", word, tag));
      return null;
    end
    request = busy[tag];
    busy.delete(tag);
    request.done = 1;
    request.status = int'(word[10:8]);
    request.tier = int'(word[14:12]);
    request.iterations = int'(word[21:16]);
    request.reads_used = int'(word[30:24]);
    request.corrected = int'(word[47:32]);
    request.complete_cycle = presented;
    if (request.status < 8) completions[request.status]++;
    count_stats(request, 1);

    limit = cfg.budget_cycles(request.budget_code) + (stalls - request.stall_at_accept);
    if (presented - request.accept_cycle > limit)
      error($sformatf(
            "%s completed %0d cycles after acceptance, budget %0d",
            request.name(),
            presented - request.accept_cycle,
            limit
            ));
    outcome = request.outcome;
    cap = cfg.iter_limit(DepthHard);
    if (outcome != null && outcome.bit_flip) cap = cfg.bf_pass_cap();
    else if (outcome != null && outcome.ms_ran) cap = cfg.iter_limit(outcome.depth);
    if (request.iterations > cap)
      error($sformatf("%s reports %0d iterations, cap %0d", request.name(), request.iterations, cap
            ));
    if (request.iterations > max_iterations) max_iterations = request.iterations;
    if (request.status != StatusOk && (request.iterations != 0 || request.corrected != 0))
      error($sformatf(
            "%s status %0d with iterations %0d corrected %0d",
            request.name(),
            request.status,
            request.iterations,
            request.corrected
            ));
    if (request.status != StatusOk && request.beats != 0)
      error($sformatf(
            "%s status %0d after %0d data beats", request.name(), request.status, request.beats));
    if (request.reads_used > reads_allowed(request) && request.peer_reads.size() == 0 &&
        !request.loose)
      error($sformatf(
            "%s reports %0d reads, %0d allowed", request.name(), request.reads_used, reads_allowed(
            request)));
    if (request.status == StatusTimeout) bump(CountTimeout, 1);
    if (request.status inside {StatusTimeout, StatusCancelled}) uncount_miscorrections(request);

    if (request.status == StatusOk) begin
      if (request.beats != cfg.k / 128)
        error($sformatf("%s OK after %0d data beats", request.name(), request.beats));
      else if (request.page != null && !same_bits(request.data, request.page.info))
        error($sformatf("%s delivered data that differs from what was written", request.name()));
      else if (!crc_passes(request.data))
        error($sformatf("%s delivered data with a failing CRC", request.name()));
      else if (!reencodes(request))
        error($sformatf("%s delivered data that does not encode to a codeword", request.name()));
    end
    if (request.loose) begin
      history_unknown[request.die] = 1;
      return request;
    end

    fire = request.accept_cycle + cfg.fire_delay(request.budget_code);
    if (request.status inside {StatusOk, StatusErased, StatusUncorrectable}) begin
      if (request.reads_used < total_reads(request) && !reads_used_ok(request))
        error($sformatf(
              "%s reports %0d reads, %0d were sent",
              request.name(),
              request.reads_used,
              total_reads(request)
              ));
      decisive = -1;
      foreach (request.reads[i])
      if (!request.reads[i].discarded && request.reads[i].last_cycle > decisive)
        decisive = request.reads[i].last_cycle;
      foreach (request.peer_reads[i])
      if (!request.peer_reads[i].discarded && request.peer_reads[i].last_cycle > decisive)
        decisive = request.peer_reads[i].last_cycle;
      if (request.cancel_cycle >= 0 && request.cancel_cycle <= decisive)
        error($sformatf(
              "%s status %0d although cancelled before its last burst ended",
              request.name(),
              request.status
              ));
      if (decisive >= fire)
        error($sformatf(
              "%s status %0d although its watchdog fired before its last burst ended",
              request.name(),
              request.status
              ));
    end

    case (request.status)
      StatusOk: begin
        if (request.rebuild_allowed && ladder_ended(request)) check_rebuild(request);
        else if (outcome == null || !outcome.success())
          error($sformatf("%s OK, the reference ladder has no successful decode (%s)",
                          request.name(), history(request)));
        else begin
          tier_ok[request.outcome_tier]++;
          if (outcome.bit_flip) begin
            bit_flip_ok++;
            if (outcome.solved) bit_flip_solved++;
          end
          if (request.tier != request.outcome_tier)
            error($sformatf(
                  "%s tier %0d, expected %0d", request.name(), request.tier, request.outcome_tier));
          if (request.iterations != outcome.iterations || request.corrected != outcome.corrected)
            error($sformatf(
                  "%s iterations %0d corrected %0d, model %0d and %0d",
                  request.name(),
                  request.iterations,
                  request.corrected,
                  outcome.iterations,
                  outcome.corrected
                  ));
          if (request.beats == cfg.k / 128) begin
            pages_compared++;
            if (!same_bits(request.data, outcome.data))
              error($sformatf("%s data differs from the model decode", request.name()));
          end
          if (request.outcome_tier >= TierRetry && request.outcome_tier <= TierSoft3)
            write_history(request, presented);
        end
      end
      StatusErased: begin
        if (outcome == null || outcome.kind != AttemptErased)
          error($sformatf("%s erased, the reference ladder did not find it erased (%s)",
                          request.name(), history(request)));
        else if (request.tier != request.outcome_tier)
          error($sformatf(
                "%s erased at tier %0d, expected %0d", request.name(), request.tier,
                request.outcome_tier));
      end
      StatusUncorrectable: begin
        if (outcome != null || !request.tier_failed ||
            next_tier(request, request.tier_now) != RebuildTier)
          error($sformatf("%s uncorrectable, the reference ladder is at tier %0d%s (%s)",
                          request.name(), request.tier_now,
                          outcome != null ? " with a result" :
                          (request.tier_failed ? " and goes on" : " and waits"), history(request)));
        if (request.tier != UncorrectableTier)
          error($sformatf("%s uncorrectable at tier %0d", request.name(), request.tier));
        if (request.rebuild_allowed && ladder_ended(request)) check_rebuild(request);
      end
      StatusTimeout, StatusCancelled: begin
        if (request.status == StatusTimeout && presented < fire)
          error($sformatf(
                "%s timed out %0d cycles after acceptance, watchdog at %0d",
                request.name(),
                presented - request.accept_cycle,
                fire - request.accept_cycle
                ));
        if (request.status == StatusCancelled && request.cancel_cycle < 0)
          error($sformatf("%s cancelled without a cancel", request.name()));
        if (request.status == StatusCancelled && request.cancel_cycle > fire + 8)
          error($sformatf(
                "%s cancelled %0d cycles after its watchdog fired",
                request.name(),
                request.cancel_cycle - fire
                ));
        if (request.status == StatusCancelled && request.beats_at_cancel > 0)
          error($sformatf("%s cancelled after a data beat was taken", request.name()));
        // a read allocated at or after the kill is not counted, nor is its tier
        low = TierHard;
        foreach (request.reads[i])
        if (request.reads[i].present_cycle < (request.status == StatusCancelled ?
                                              request.cancel_cycle : fire) &&
            request.reads[i].tier > low)
          low = request.reads[i].tier;
        foreach (request.peer_reads[i])
        if (request.peer_reads[i].present_cycle < (request.status == StatusCancelled ?
                                                   request.cancel_cycle : fire))
          low = RebuildTier;
        if (request.rebuild_allowed && ladder_ended(request)) count_killed_rebuild(request);
        if (request.tier < low || request.tier > allowed_tier_high(request))
          error($sformatf(
                "%s tier %0d with %0d reads, the reference ladder allows %0d to %0d (%s)",
                request.name(),
                request.tier,
                request.reads_used,
                low,
                allowed_tier_high(
                    request
                ),
                history(request)
                ));
      end
      default: error($sformatf("%s unknown status %0d", request.name(), request.status));
    endcase
    return request;
  endfunction

  function bit reencodes(tvn_tb_request request);
    bits_t scrambled;
    bits_t codeword;
    scrambled = new[cfg.k];
    foreach (scrambled[i]) scrambled[i] = request.data[i];
    scramble(seed_of(request.die, request.page_addr, request.cw_index), scrambled);
    model_encode(scrambled, cfg.n, codeword);
    return model_syndrome_weight(
        codeword
    ) == 0 && (request.page == null || same_bits(
        codeword, request.page.codeword
    ));
  endfunction

  function string history(tvn_tb_request request);
    string text;
    text = $sformatf("accepted at %0d", request.accept_cycle);
    if (request.cancel_cycle >= 0)
      text = {text, $sformatf(", cancelled at %0d", request.cancel_cycle)};
    foreach (request.reads[i])
    text = {
      text,
      $sformatf(
          ", read %0d tier %0d.%0d ID %0d burst end %0d %s%s",
          i + 1,
          request.reads[i].tier,
          request.reads[i].tier_index,
          request.reads[i].read_id,
          request.reads[i].last_cycle,
          request.reads[i].attempt == null ? "pending" : request.reads[i].attempt.kind.name(),
          request.reads[i].discarded ? " discarded" : ""
      )
    };
    foreach (request.decodes[i])
    if (request.decodes[i].depth != DepthHard)
      text = {
        text,
        $sformatf(
            ", soft depth %0d %s after %0d iterations",
            request.decodes[i].depth,
            request.decodes[i].kind.name(),
            request.decodes[i].ms_iterations
        )
      };
    return text;
  endfunction

  function int reads_before(tvn_tb_request request, longint cycle);
    int count;
    count = 0;
    foreach (request.reads[i]) if (request.reads[i].present_cycle < cycle) count++;
    foreach (request.peer_reads[i]) if (request.peer_reads[i].present_cycle < cycle) count++;
    return count > 127 ? 127 : count;
  endfunction

  // a kill during a rebuild is no failed rebuild: the slot is certain once a peer read
  // went out, and a mismatch or CRC failure may have been counted before the kill took effect
  function void count_killed_rebuild(tvn_tb_request request);
    tvn_tb_rebuild rebuild;
    rebuild = request.rebuild;
    bump_rebuild(CountRebuildStart, request.peer_reads.size() > 0);
    if (rebuild == null || rebuild.entry_mismatch || rebuild.lost.size() != 1)
      bump_rebuild(CountStripeMismatch, 0);
    if (rebuild != null && rebuild.result == RebuildCrcFail) bump_rebuild(CountRebuildCrc, 0);
  endfunction

  function void final_check();
    longint kill;
    foreach (busy[tag])
    error($sformatf("%s never completed, %s", busy[tag].name(), history(busy[tag])));
    foreach (all[i]) begin
      if (all[i].loose || !all[i].done || all[i].status < 0) continue;
      // a cancelled or timed-out request counts the reads allocated before its kill
      if (all[i].status inside {StatusTimeout, StatusCancelled}) begin
        kill = all[i].status == StatusCancelled ? all[i].cancel_cycle :
            all[i].accept_cycle + cfg.fire_delay(all[i].budget_code);
        if (all[i].reads_used > total_reads(all[i]) ||
            all[i].reads_used < reads_before(all[i], kill))
          error($sformatf(
                "%s reported %0d reads, %0d were sent, %0d of them before its kill",
                all[i].name(),
                all[i].reads_used,
                total_reads(all[i]),
                reads_before(
                    all[i], kill
                )
                ));
        continue;
      end
      if (!reads_used_ok(all[i]))
        error($sformatf(
              "%s reported %0d reads, %0d were sent",
              all[i].name(),
              all[i].reads_used,
              total_reads(all[i])
              ));
    end
  endfunction

  function void check_count(count_e kind, int value);
    if (value < count_low[kind] || value > count_high[kind])
      error($sformatf(
            "counter %s reads %0d, expected %0d to %0d",
            kind.name(),
            value,
            count_low[kind],
            count_high[kind]
            ));
  endfunction

  function void check_rebuild_count(rebuild_count_e kind, int value);
    if (value < rebuild_low[kind] || value > rebuild_high[kind])
      error($sformatf(
            "counter %s reads %0d, expected %0d to %0d",
            kind.name(),
            value,
            rebuild_low[kind],
            rebuild_high[kind]
            ));
  endfunction

  function string stats_name(int word);
    if (word < StatsStatus) return $sformatf("tier %0d completions", word - StatsTier);
    if (word < StatsPasses) return $sformatf("status %0d completions", word - StatsStatus);
    if (word < StatsIterations) return $sformatf("%0d-pass bit-flipping decodes", word - StatsPasses);
    if (word < StatsDie) return $sformatf("%0d-iteration min-sum decodes", word - StatsIterations);
    return $sformatf("die %0d completions", word - StatsDie);
  endfunction

  function bit stats_listed(int word);
    return (word >= StatsTier && word <= StatsTier + UncorrectableTier) ||
        (word >= StatsStatus && word < StatsStatus + 5) ||
        (word >= StatsPasses && word < StatsPasses + 9) ||
        (word >= StatsIterations && word < StatsIterations + 21) ||
        (word >= StatsDie && word < StatsDie + 32);
  endfunction

  function void check_stats_word(int word, int unsigned value);
    if (!stats_built || !stats_listed(word)) begin
      if (value != 0)
        error($sformatf("statistics word 0x%03h reads %0d, expected zero", 'h800 + 4 * word, value));
      return;
    end
    if (value < stats_low[word] ||
        (value > stats_high[word] && !(decodes_unknown && word >= StatsPasses && word < StatsDie)))
      error($sformatf(
            "statistics counter 0x%03h (%s) reads %0d, expected %0d to %0d",
            'h800 + 4 * word,
            stats_name(
                word
            ),
            value,
            stats_low[word],
            stats_high[word]
            ));
  endfunction

  function string summary();
    return $sformatf(
        {
          "%0d requests: %0d ok, %0d uncorrectable, %0d erased, %0d timeout, ",
          "%0d cancelled, ok at tier 0/1/2/3/4 %0d/%0d/%0d/%0d/%0d, max iterations %0d, ",
          "raw BER %0.2e, attempts fault/length/erased/bypass/decoded/failed/crc/swept/merged ",
          "%0d/%0d/%0d/%0d/%0d/%0d/%0d/%0d/%0d, bit-flip ok/solved/failed %0d/%0d/%0d, ",
          "soft decodes %0d, tiers entered %0d/%0d/%0d/%0d/%0d/%0d, leftover reads %0d, ",
          "rebuilds ok/failed %0d/%0d, peer reads %0d"
        },
        all.size(),
        completions[0],
        completions[1],
        completions[2],
        completions[3],
        completions[4],
        tier_ok[0],
        tier_ok[1],
        tier_ok[2],
        tier_ok[3],
        tier_ok[4],
        max_iterations,
        raw_bits > 0 ? real'(raw_errors) / real'(raw_bits) : 0.0,
        attempts[0],
        attempts[1],
        attempts[2],
        attempts[3],
        attempts[4],
        attempts[5],
        attempts[6],
        attempts[7],
        attempts[8],
        bit_flip_ok,
        bit_flip_solved,
        bit_flip_failed,
        soft_decodes,
        tier_entered[0],
        tier_entered[1],
        tier_entered[2],
        tier_entered[3],
        tier_entered[4],
        tier_entered[5],
        leftovers,
        rebuilds_ok,
        rebuilds_failed,
        peer_reads
    );
  endfunction
endclass

typedef enum int {
  WriteRandom,
  WriteZeros,
  WriteOnes
} write_data_e;

// one write packet, its expected program packet and completion, and what became of it
class tvn_tb_write;
  int serial;
  int tag;
  int die;
  int page_addr;
  int cw_index;
  int page_type;
  write_data_e kind;
  int length_delta;
  cells_e cells;
  real raw_ber;
  real retention;
  bit [127:0] header;
  bit [127:0] beats[$];

  // user data then CRC, what a read of the programmed page must return
  bits_t info;
  // header beat then codeword, and the start and abort flags of every beat
  bits_t program_bits;
  bits_t program_user;
  int completion;

  longint header_cycle = -1;
  longint last_in_cycle = -1;
  longint first_program_cycle = -1;
  longint last_program_cycle = -1;
  longint queued_cycle = -1;
  int queued_behind;
  longint complete_cycle = -1;
  bit cut;
  bit lost;
  bit done;
  int status = -1;
  int mismatches;

  // at the channel sequencer model
  bit programmed;
  bit dropped;
  string drop_reason;
  longint program_done_cycle = -1;

  function bit length_error();
    return length_delta != 0;
  endfunction

  function string name();
    return $sformatf(
        "write %0d (tag %0d die %0d page 0x%0h cw %0d type %0d, %0d data beats)",
        serial,
        tag,
        die,
        page_addr,
        cw_index,
        page_type,
        beats.size()
    );
  endfunction
endclass

// compares every program beat and write completion with the model, in packet order
class tvn_tb_write_checker;
  tvn_tb_scoreboard sb;
  tvn_tb_config cfg;
  tvn_tb_write all[$];
  // header taken and completion not yet taken
  tvn_tb_write open[$];
  // header taken and program packet not yet ended
  tvn_tb_write programs[$];
  // program packet ended and completion not yet taken
  tvn_tb_write completions[$];
  int program_beat;

  // counts since reset or the last clear, as the registers hold them
  int sent;
  int length_errors;
  bit length_event;

  int sent_total;
  int length_total;
  int completed_total;
  int lost_total;
  int max_open;

  function new(tvn_tb_scoreboard sb, tvn_tb_config cfg);
    this.sb  = sb;
    this.cfg = cfg;
  endfunction

  function int program_beats();
    return 1 + cfg.n / 128;
  endfunction

  function bit [127:0] program_word(tvn_tb_write packet, int beat);
    bit [127:0] word;
    for (int i = 0; i < 128; i++) word[i] = packet.program_bits[128*beat+i][0];
    return word;
  endfunction

  function bit [1:0] user_bits(tvn_tb_write packet, int beat);
    return {packet.program_user[2*beat+1][0], packet.program_user[2*beat][0]};
  endfunction

  // expected figures from the model, and the model itself held against the specification
  function void prepare(tvn_tb_write packet);
    bits_t data;
    bits_t scrambled;
    bits_t codeword;
    bit [31:0] crc;
    bit [127:0] header;
    int data_beats;
    int k;
    int n;
    int status;
    k = cfg.k;
    n = cfg.n;
    data_beats = k / 128;

    // information word
    packet.info = new[k];
    foreach (packet.info[i]) packet.info[i] = 0;
    foreach (packet.beats[b])
    if (b < data_beats)
      for (int i = 0; i < 128; i++)
      if (128 * b + i < k - 32) packet.info[128*b+i] = byte'(packet.beats[b][i]);
    crc = crc32(packet.info, k - 32);
    for (int i = 0; i < 32; i++) packet.info[k-32+i] = byte'(crc[31-i]);

    // model
    data = new[128 * packet.beats.size()];
    foreach (packet.beats[b])
    for (int i = 0; i < 128; i++) data[128*b+i] = byte'(packet.beats[b][i]);
    packet.completion = model_write_packet(packet.header, data, packet.beats.size(), n,
                                           packet.program_bits, packet.program_user);

    // the model against the header, scrambler and code of the specification
    header = '0;
    header[12:8] = 5'(packet.tag);
    header[20:16] = 5'(packet.die);
    header[26:24] = 3'(packet.page_type);
    header[55:32] = 24'(packet.page_addr);
    header[65:64] = 2'(packet.cw_index);
    status = packet.length_error() ? 1 : 0;
    scrambled = packet.info;
    scramble(seed_of(packet.die, packet.page_addr, packet.cw_index), scrambled);
    codeword = new[n];
    foreach (codeword[i]) codeword[i] = packet.program_bits[128+i];
    if (packet.completion != ({6'd0, 2'(status), 3'd0, 5'(packet.tag)}))
      sb.error($sformatf("model completion 0x%04h for %s", packet.completion, packet.name()));
    if (program_word(packet, 0) != header)
      sb.error($sformatf("model program header differs from the write header of %s", packet.name()
               ));
    for (int i = 0; i < k; i++)
    if (codeword[i] != scrambled[i]) begin
      sb.error($sformatf(
               "model codeword bit %0d is not the scrambled information of %s", i, packet.name()));
      break;
    end
    if (model_syndrome_weight(codeword) != 0)
      sb.error($sformatf("model codeword of %s has a nonzero syndrome", packet.name()));
    for (int b = 0; b < program_beats(); b++)
    if (user_bits(packet, b) != {b == program_beats() - 1 && status == 1, b == 0})
      sb.error($sformatf(
               "model flags %b on program beat %0d of %s", user_bits(packet, b), b, packet.name()));
  endfunction

  function void on_header(tvn_tb_write packet, longint cycle);
    if (open.size() >= WriteQueueDepth)
      sb.error($sformatf(
               "header of %s taken while %0d write packets await their completion",
               packet.name(),
               open.size()
               ));
    packet.header_cycle = cycle;
    open.push_back(packet);
    programs.push_back(packet);
    if (open.size() > max_open) max_open = open.size();
  endfunction

  function void on_last_in(tvn_tb_write packet, longint cycle);
    packet.last_in_cycle = cycle;
  endfunction

  function void on_program(bit [127:0] data, bit last, bit [1:0] flags, longint cycle);
    tvn_tb_write packet;
    bit [127:0] expected;
    bit [1:0] expected_flags;
    bit expected_last;
    if (programs.size() == 0) begin
      sb.error($sformatf("program beat (last %0d, flags %b) with no write packet taken", last, flags
               ));
      return;
    end
    packet = programs[0];
    if (program_beat == 0) packet.first_program_cycle = cycle;
    expected = program_word(packet, program_beat);
    expected_flags = user_bits(packet, program_beat);
    expected_last = program_beat == program_beats() - 1;
    if (data != expected || flags != expected_flags || last != expected_last) begin
      if (packet.mismatches == 0)
        sb.error($sformatf(
                 "program beat %0d of %s: data %s, last %0d flags %b, expected last %0d flags %b",
                 program_beat,
                 packet.name(),
                 data == expected ? "exact" : "differs",
                 last,
                 flags,
                 expected_last,
                 expected_flags
                 ));
      packet.mismatches++;
    end
    program_beat++;
    if (program_beat < program_beats()) return;

    // the completion is queued as the last beat is taken
    program_beat = 0;
    void'(programs.pop_front());
    packet.last_program_cycle = cycle;
    packet.queued_cycle = cycle;
    packet.queued_behind = completions.size();
    completions.push_back(packet);
    if (packet.length_error()) begin
      length_errors++;
      length_total++;
      length_event = 1;
    end else begin
      sent++;
      sent_total++;
    end
  endfunction

  function void on_completion(bit [15:0] word, longint cycle);
    tvn_tb_write packet;
    if (completions.size() == 0) begin
      sb.error($sformatf("write completion 0x%04h with no program packet ended", word));
      return;
    end
    packet = completions.pop_front();
    if (word != 16'(packet.completion))
      sb.error(
          $sformatf(
          "write completion 0x%04h for %s, expected 0x%04h", word, packet.name(), packet.completion
          ));
    packet.done = 1;
    packet.status = int'(word[9:8]);
    packet.complete_cycle = cycle;
    completed_total++;
    foreach (open[i])
    if (open[i] == packet) begin
      open.delete(i);
      break;
    end
  endfunction

  // reset ends the packet in flight and loses every completion not yet taken
  function void on_reset();
    foreach (open[i]) begin
      open[i].lost = 1;
      lost_total++;
    end
    open.delete();
    programs.delete();
    completions.delete();
    program_beat = 0;
    clear_counts();
    length_event = 0;
  endfunction

  function void clear_counts();
    sent = 0;
    length_errors = 0;
  endfunction

  function bit quiet();
    return open.size() == 0;
  endfunction

  function string summary();
    return $sformatf(
        "%0d write packets: %0d completed, %0d sent, %0d length errors, %0d lost to reset, at most %0d open",
        all.size(),
        completed_total,
        sent_total,
        length_total,
        lost_total,
        max_open
    );
  endfunction
endclass

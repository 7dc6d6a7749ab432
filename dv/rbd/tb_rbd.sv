`include "tvn_tb_rng.svh"

module tb_rbd;
  import tvn_pkg::*;

  parameter int unsigned Z = 64;

  localparam int K = 64 * Z;
  localparam int Beats = K / StreamWidth;
  localparam int Columns = 64;
  localparam int Records = 4;
  localparam int Slots = RebuildSlotCount;
  localparam int Members = MembersMax;
  localparam int Stripes = StripeCount;
  localparam int OutstandingMax = 8;
  localparam int ReleaseBound = Beats + 8;
  localparam int StaleTag = 31;
  // longest wait of the sink for one column of a killed stream
  localparam int RowWait = Z > 128 ? Z / 128 + 4 : 4;

  typedef logic [K-1:0] word_t;

  typedef enum int {
    RecordIdle,
    RecordAccepted,
    RecordReserving,
    RecordOwned,
    RecordEnded
  } record_state_e;

  typedef enum int {
    ExpectSuccess,
    ExpectEntryMismatch,
    ExpectLostMismatch,
    ExpectErased,
    ExpectExhausted
  } expect_e;

  typedef enum int {
    AimGood,
    AimLostNone,
    AimLostTwo,
    AimWriteAfterAccept,
    AimGrantCycleWrite
  } aim_e;

  typedef enum int {
    AnswerFail,
    AnswerErased,
    AnswerClean
  } answer_kind_e;

  typedef struct {
    int record;
    int tag;
    int gen;
    int slot;
    int member;
    int attempt;
    answer_kind_e kind;
    bit stale;
    longint due;
  } answer_t;

  typedef struct {
    int record;
    int tag;
    int gen;
    int slot;
    int member;
    bit stale;
    bit bogus;
    longint due;
  } transfer_t;

  typedef struct {
    int record;
    int slot;
    int member;
    longint due;
  } lookup_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  tvn_rbd_reserve_if reserve_if ();
  tvn_peer_if peer_if ();
  tvn_accumulate_if accumulate_if ();
  tvn_source_if #(.Z(Z)) rebuilt_if ();
  tvn_rbd_regs_if regs_if ();
  tvn_accept_if accept_if ();
  tvn_kill_if kill_if ();
  tvn_config_if config_if ();
  tvn_event_if events_if ();

  tvn_rbd #(
      .Z(Z)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .reserve(reserve_if),
      .peer(peer_if),
      .accumulate(accumulate_if),
      .rebuilt(rebuilt_if),
      .regs(regs_if),
      .accept(accept_if),
      .kill(kill_if),
      .config_bus(config_if),
      .events(events_if)
  );

  tvn_tb_rng rng;
  longint cycle;
  int errors;
  string phase;
  bit quiet;

  // descriptor model
  int desc_count[Stripes];
  int desc_die[Stripes][Members];
  int desc_block[Stripes][Members];
  bit desc_known[Stripes][Members];
  int write_count[Stripes];
  int page_bits;
  int sample[TagCount];
  int peer_retries;
  int retry_entries[7];

  // requests
  record_state_e record_state[Records];
  int record_tag[Records];
  int record_gen[Records];
  int record_die[Records];
  int record_page_addr[Records];
  int record_page_type[Records];
  int record_stripe[Records];
  int record_slot[Records];
  aim_e record_aim[Records];
  expect_e record_expect[Records];
  int record_members[Records];
  int record_attempt_last[Records];
  int record_outstanding[Records];
  int record_last_first[Records];
  int record_lost_member[Records];
  bit record_killed[Records];
  bit record_cause_seen[Records];
  bit record_streaming[Records];
  bit record_write_done[Records];
  int record_column[Records];
  longint record_reserve_at[Records];
  longint record_owned_since[Records];
  longint record_deadline[Records];
  int member_die[Records][Members];
  int member_page_addr[Records][Members];
  bit member_lost[Records][Members];
  int member_fails[Records][Members];
  int member_erase_at[Records][Members];
  int member_attempts[Records][Members];
  bit member_waiting[Records][Members];
  bit member_retry[Records][Members];
  bit member_accumulated[Records][Members];
  word_t words[Records][Members];
  word_t expected[Records];
  int tag_record[TagCount];
  int tag_gen[TagCount];
  int reserve_queue[$];

  // sequencer and output unit models
  answer_t answers[$];
  transfer_t transfers[$];
  lookup_t lookups[$];
  bit transfer_active;
  transfer_t transfer_now;
  word_t transfer_word;
  int transfer_beat;
  int kill_beat;

  // owners of the slots and their transfers, for the release check
  int slot_tag[Slots];
  int slot_gen[Slots];
  bit slot_busy_before[Slots];
  bit inflow_open[Slots];

  // directed cases of a transfer around the release of its slot
  bit directed;
  bit directed_request;
  bit directed_fail;
  int directed_offset;
  int directed_record;
  bit directed_formed;
  bit directed_hold;
  bit directed_moving;
  transfer_t held[$];
  longint planned_start;
  longint planned_kill;
  longint planned_fail;

  // peer requests of both slots side by side
  bit turn = 1'b0;
  bit turn_watch = 1'b0;
  int turn_requests = 0;
  int turn_slots[$];

  // peer requests on offer at a kill of their owner
  bit withdraw = 1'b0;
  bit withdraw_fail;
  bit withdraw_again;
  bit withdraw_hold;
  int withdraw_tag;
  int withdraw_record;
  int withdraw_offset;
  int withdraw_member;
  longint withdraw_kill_at;

  // checks carried to the next cycle
  bit read_check;
  logic [ApbDataWidth-1:0] read_expected;
  bit lookup_check;
  bit lookup_pending;
  int lookup_expected_die;
  int lookup_expected_page_addr;
  int lookup_pending_die;
  int lookup_pending_page_addr;
  bit granted_before;
  int mismatch_seen;
  int mismatch_due;
  int mismatch_optional;
  int start_seen;
  int reset_cycles = 0;

  // stimulus rates
  real p_request;
  real p_req_ready;
  real p_header_ready;
  real p_data_ready;
  real p_kill;
  real p_mid_kill;
  real p_write;
  real p_stale;
  real p_bogus;
  real p_failure;
  real p_reset;
  int answer_delay_max;

  // coverage
  int n_success[4];
  int n_even_success;
  int n_entry_count;
  int n_entry_sample;
  int n_entry_grant_write;
  int n_lost_none;
  int n_lost_two;
  int n_erased;
  int n_exhausted;
  int n_retry_success;
  int n_limit_zero;
  int n_limit_eight;
  int n_kill_reserving;
  int n_kill_run;
  int n_kill_mid_transfer;
  int n_kill_offer;
  int n_kill_stream;
  int n_kill_other;
  int n_stale_outcomes;
  int n_stale_transfers;
  int n_bogus_transfers;
  int n_refused_writes;
  int n_writes;
  int n_reads_checked;
  int n_lookups;
  int n_both_busy_waiting;
  int n_resets_mid;
  int n_req_held;
  int n_page_bits_clamped;
  int n_fail_while_filling;
  int n_release_fail_held;
  int n_release_kill_held;
  int n_withdrawn_reads;
  int n_withdrawn_fails;

  function automatic void fail(string text);
    errors++;
    $display("ERROR cycle %0d, %s: %s", cycle, phase, text);
    $display("rbd_unit Z=%0d: FAIL (stopped at the first error)", Z);
    $fatal(1);
  endfunction

  function automatic void need(string name, int count, int minimum);
    if (count < minimum) fail($sformatf("only %0d %s, at least %0d needed", count, name, minimum));
  endfunction

  // crc-32 of the user bits as the encoder stores it, bit 0 first
  function automatic logic [31:0] crc_of(input word_t word, input int count);
    logic [31:0] crc = 32'hFFFFFFFF;
    for (int n = 0; n < count; n++) begin
      logic feedback = crc[31] ^ word[n];
      crc = {crc[30:0], 1'b0};
      if (feedback) crc ^= 32'h04C11DB7;
    end
    return ~crc;
  endfunction

  function automatic void store_crc(ref word_t word);
    logic [31:0] crc = crc_of(word, K - 32);
    for (int i = 0; i < 32; i++) word[K-32+i] = crc[31-i];
  endfunction

  function automatic word_t random_word();
    word_t word;
    for (int i = 0; i < K; i += 64) word[i+:64] = rng.next();
    return word;
  endfunction

  function automatic int clamp8(int value);
    return value > 8 ? 8 : value;
  endfunction

  function automatic int mask_of(int bits);
    int used = bits > 24 ? 24 : bits;
    return (1 << used) - 1;
  endfunction

  function automatic bit any_slot_busy();
    return regs_if.slot_busy != '0;
  endfunction

  function automatic int active_records();
    int count = 0;
    for (int r = 0; r < Records; r++) if (record_state[r] != RecordIdle) count++;
    return count;
  endfunction

  function automatic int owned_records();
    int count = 0;
    for (int r = 0; r < Records; r++) if (record_state[r] == RecordOwned) count++;
    return count;
  endfunction

  function automatic int owner_record(int slot);
    for (int r = 0; r < Records; r++) begin
      if ((record_state[r] == RecordOwned || record_state[r] == RecordEnded) &&
          record_slot[r] == slot)
        return r;
    end
    return -1;
  endfunction

  // stripe layouts: distinct dies, so that only a duplicated word makes two members lost
  function automatic int layout_count(int stripe);
    case (stripe)
      0: return 2;
      1: return 3;
      2: return 32;
      3: return 32;
      4: return 5;
      5: return rng.chance(0.5) ? rng.range(0, 1) : rng.range(33, 63);
      default: return rng.chance(0.5) ? rng.range(2, 6) : rng.range(7, 32);
    endcase
  endfunction

  function automatic void new_layout(int stripe, ref int dies[Members], ref int blocks[Members]);
    int order[Members];
    for (int m = 0; m < Members; m++) order[m] = m;
    for (int m = Members - 1; m > 0; m--) begin
      int j = rng.range(0, m);
      int t = order[m];
      order[m] = order[j];
      order[j] = t;
    end
    for (int m = 0; m < Members; m++) begin
      dies[m]   = order[m];
      blocks[m] = int'(rng.next() & 64'hFFFFFF);
    end
    if (stripe == 3 || stripe == 4 || (stripe >= 6 && rng.chance(0.2))) begin
      int first = rng.range(0, 1);
      int second = rng.range(2, 4);
      dies[second]   = dies[first];
      blocks[second] = blocks[first];
    end
  endfunction

  // register block model
  task automatic drive_member_write(int stripe, int member, int die, int block);
    regs_if.member_write = 1'b1;
    regs_if.member_addr = {stripe_t'(stripe), member_t'(member)};
    regs_if.wdata = ApbDataWidth'({3'b0, DieWidth'(die), PageAddrWidth'(block)}) |
        (ApbDataWidth'(rng.range(0, 7)) << 29);
  endtask

  task automatic drive_count_write(int stripe, int count);
    regs_if.count_write = 1'b1;
    regs_if.count_index = stripe_t'(stripe);
    regs_if.wdata = ApbDataWidth'(count) | (ApbDataWidth'(rng.next()) << 8);
  endtask

  function automatic bit stripe_free(int stripe);
    return !regs_if.stripe_busy[stripe];
  endfunction

  // setup writes still to send, in order
  int setup_stripe[$];
  int setup_member[$];
  int setup_value[$];
  int setup_block[$];
  int page_bits_wanted = -1;
  longint page_bits_kept_until;

  function automatic void plan_layout(int stripe, bit words_too);
    int dies  [Members];
    int blocks[Members];
    new_layout(stripe, dies, blocks);
    if (words_too) begin
      for (int m = 0; m < Members; m++) begin
        setup_stripe.push_back(stripe);
        setup_member.push_back(m);
        setup_value.push_back(dies[m]);
        setup_block.push_back(blocks[m]);
      end
    end
    setup_stripe.push_back(stripe);
    setup_member.push_back(-1);
    setup_value.push_back(layout_count(stripe));
    setup_block.push_back(0);
  endfunction

  function automatic void model_reset();
    for (int d = 0; d < Stripes; d++) begin
      desc_count[d]  = 0;
      write_count[d] = 0;
    end
    page_bits = 0;
    for (int t = 0; t < TagCount; t++) begin
      sample[t] = 0;
      tag_record[t] = -1;
    end
    for (int r = 0; r < Records; r++) record_state[r] = RecordIdle;
    reserve_queue.delete();
    answers.delete();
    transfers.delete();
    lookups.delete();
    held.delete();
    transfer_active = 1'b0;
    for (int s = 0; s < Slots; s++) begin
      slot_busy_before[s] = 1'b0;
      inflow_open[s] = 1'b0;
    end
    read_check = 1'b0;
    lookup_check = 1'b0;
    lookup_pending = 1'b0;
    granted_before = 1'b0;
  endfunction

  // expectation of a request at its grant, from the descriptor as it stands after
  // the register writes of the grant cycle
  function automatic void plan_rebuild(int r);
    int stripe = record_stripe[r];
    int count = desc_count[stripe];
    int mask;
    int lost = 0;
    int entries;
    int parity;
    word_t sum;
    word_t correction;
    record_members[r] = count;
    record_outstanding[r] = 0;
    record_last_first[r] = -1;
    record_cause_seen[r] = 1'b0;
    record_streaming[r] = 1'b0;
    record_column[r] = 0;
    record_lost_member[r] = -1;
    entries = record_page_type[r] < 7 ? clamp8(retry_entries[record_page_type[r]]) : 0;
    record_attempt_last[r] = clamp8(peer_retries) < entries ? clamp8(peer_retries) : entries;
    for (int m = 0; m < Members; m++) begin
      member_attempts[r][m] = 0;
      member_waiting[r][m] = 1'b0;
      member_retry[r][m] = 1'b0;
      member_accumulated[r][m] = 1'b0;
      member_fails[r][m] = 0;
      member_erase_at[r][m] = -1;
      member_lost[r][m] = 1'b0;
    end
    if (count < 2 || count > 32 || sample[record_tag[r]] != write_count[stripe]) begin
      record_expect[r] = ExpectEntryMismatch;
      if (count < 2 || count > 32) n_entry_count++;
      else if (record_aim[r] == AimGrantCycleWrite && record_write_done[r]) n_entry_grant_write++;
      else n_entry_sample++;
      return;
    end
    mask = mask_of(page_bits);
    if (page_bits > 24) n_page_bits_clamped++;
    for (int m = 0; m < count; m++) begin
      if (!desc_known[stripe][m])
        fail($sformatf("member %0d of stripe %0d never written", m, stripe));
      member_die[r][m] = desc_die[stripe][m];
      member_page_addr[r][m] = (desc_block[stripe][m] & ~mask) | (record_page_addr[r] & mask);
      member_lost[r][m] = desc_die[stripe][m] == record_die[r] &&
          (desc_block[stripe][m] & ~mask & 32'hFFFFFF) == (record_page_addr[r] & ~mask & 32'hFFFFFF);
      if (member_lost[r][m]) begin
        lost++;
        record_lost_member[r] = m;
      end
    end
    for (int m = 0; m < count; m++) words[r][m] = random_word();
    if (lost != 1) begin
      record_expect[r] = ExpectLostMismatch;
      if (lost == 0) n_lost_none++;
      else n_lost_two++;
      return;
    end

    // member failures, at most one kind of failure for the whole rebuild
    record_expect[r] = ExpectSuccess;
    for (int m = 0; m < count; m++) begin
      if (!member_lost[r][m] && rng.chance(p_failure)) begin
        member_fails[r][m] = rng.chance(0.5) ? record_attempt_last[r] :
            rng.range(0, record_attempt_last[r]);
      end
    end
    if (directed) begin
      // the highest peer fails, so the others are issued before the failure
      if (directed_fail) begin
        int m = count - 1;
        while (member_lost[r][m]) m--;
        record_expect[r]   = ExpectExhausted;
        member_fails[r][m] = record_attempt_last[r] + 1;
      end
    end else if (withdraw) begin
      if (withdraw_fail && !withdraw_again) begin
        int m = 0;
        while (member_lost[r][m]) m++;
        record_expect[r]   = ExpectExhausted;
        member_fails[r][m] = record_attempt_last[r] + 1;
      end
    end else if (!turn && rng.chance(0.1)) begin
      int m;
      do m = rng.range(0, count - 1); while (member_lost[r][m]);
      record_expect[r] = ExpectErased;
      member_erase_at[r][m] = member_fails[r][m];
    end else if (!turn && rng.chance(0.1)) begin
      int m;
      do m = rng.range(0, count - 1); while (member_lost[r][m]);
      record_expect[r]   = ExpectExhausted;
      member_fails[r][m] = record_attempt_last[r] + 1;
    end

    // Every member holds a clean word and one peer holds the parity of the user
    // bits of the others, so the rebuilt word is the word of the lost member.
    do parity = rng.range(0, count - 1); while (member_lost[r][parity]);
    sum = '0;
    for (int m = 0; m < count; m++) begin
      if (m != parity) begin
        store_crc(words[r][m]);
        sum ^= words[r][m];
      end
    end
    words[r][parity] = sum;
    store_crc(words[r][parity]);
    expected[r] = words[r][record_lost_member[r]];

    // the same word from the xor of the peers and the crc of an all-zero word
    sum = '0;
    for (int m = 0; m < count; m++) if (!member_lost[r][m]) sum ^= words[r][m];
    correction = '0;
    if ((count - 1) % 2 == 0) begin
      logic [31:0] zero_crc = crc_of('0, K - 32);
      for (int i = 0; i < 32; i++) correction[K-32+i] = zero_crc[31-i];
    end
    if ((sum ^ correction) != expected[r]) fail("reference words disagree");
    begin
      logic [31:0] stored;
      for (int i = 0; i < 32; i++) stored[31-i] = expected[r][K-32+i];
      if (crc_of(expected[r], K - 32) != stored) fail("reference word fails its own crc");
    end
  endfunction

  // Takes the live entries of record r out of a queue of answers or transfers. With allow_stale,
  // a random share of them stays in the queue marked stale.
  class record_entries #(
      type Entry = answer_t
  );
    static function void drop(ref Entry entries[$], input int r, input bit allow_stale,
                              input tvn_tb_rng rng, input real p_stale);
      Entry kept[$];
      foreach (entries[i]) begin
        if (entries[i].record == r && !entries[i].stale) begin
          if (allow_stale && rng.chance(p_stale)) begin
            Entry entry = entries[i];
            entry.stale = 1'b1;
            kept.push_back(entry);
          end
        end else begin
          kept.push_back(entries[i]);
        end
      end
      entries = kept;
    endfunction
  endclass

  function automatic void drop_answers(int r, bit allow_stale);
    record_entries#(answer_t)::drop(answers, r, allow_stale, rng, p_stale);
    record_entries#(transfer_t)::drop(transfers, r, allow_stale, rng, p_stale);
    if (transfer_active && transfer_now.record == r) transfer_now.stale = 1'b1;
  endfunction

  function automatic void end_record(int r, longint deadline);
    record_state[r] = RecordEnded;
    record_deadline[r] = deadline;
    foreach (reserve_queue[i]) begin
      if (reserve_queue[i] == r) begin
        reserve_queue.delete(i);
        break;
      end
    end
  endfunction

  function automatic void free_record(int r);
    tag_record[record_tag[r]] = -1;
    record_state[r] = RecordIdle;
    foreach (reserve_queue[i]) begin
      if (reserve_queue[i] == r) begin
        reserve_queue.delete(i);
        break;
      end
    end
  endfunction

  // monitor between the edges: the handshakes seen here happen at the next edge
  always @(negedge clk) begin
    if (rst_n) begin
      check_release();
      observe_directed();
      check_outputs();
      observe_accept();
      observe_registers();
      observe_requests();
      observe_outcome();
      observe_accumulate();
      observe_rebuilt();
      observe_reserve();
      observe_kill();
    end
  end

  task automatic check_outputs();
    logic [TagCount-1:0] busy = kill_if.busy;
    for (int d = 0; d < Stripes; d++) begin
      if (regs_if.member_count[d] != MemberCountWidth'(desc_count[d]))
        fail($sformatf(
             "member count %0d is %0d, model %0d", d, regs_if.member_count[d], desc_count[d]));
      if (regs_if.write_count[d] != WriteCountWidth'(write_count[d]))
        fail($sformatf(
             "write count %0d is %0d, model %0d", d, regs_if.write_count[d], write_count[d]));
    end
    if (regs_if.page_bits != PageBitsWidth'(page_bits)) fail("page bits differ from the model");
    if (read_check) begin
      if (regs_if.member_rdata != read_expected)
        fail($sformatf("member word read %h, model %h", regs_if.member_rdata, read_expected));
      n_reads_checked++;
    end
    read_check = 1'b0;
    if (lookup_check) begin
      if (peer_if.lookup_die != DieWidth'(lookup_expected_die) ||
          peer_if.lookup_page_addr != PageAddrWidth'(lookup_expected_page_addr))
        fail($sformatf(
             "member lookup die %0d page %h, model die %0d page %h",
             peer_if.lookup_die,
             peer_if.lookup_page_addr,
             lookup_expected_die,
             lookup_expected_page_addr
             ));
      n_lookups++;
    end
    lookup_check = lookup_pending;
    lookup_expected_die = lookup_pending_die;
    lookup_expected_page_addr = lookup_pending_page_addr;
    lookup_pending = 1'b0;
    if (events_if.events.rebuild_start != granted_before)
      fail("rebuild_start not one cycle after a grant");
    if (events_if.events.rebuild_start) start_seen++;
    if (events_if.events.stripe_mismatch) mismatch_seen++;
    granted_before = 1'b0;

    // busy tags, slots and descriptors
    for (int t = 0; t < TagCount; t++) begin
      int r = tag_record[t];
      bit owned = r >= 0 && record_state[r] == RecordOwned && cycle >= record_owned_since[r];
      bit ending = r >= 0 && record_state[r] == RecordEnded;
      bit held = r >= 0 && (record_state[r] == RecordOwned || ending);
      if (owned && !busy[t]) fail($sformatf("tag %0d not busy while it holds a slot", t));
      if (busy[t] && !held) fail($sformatf("tag %0d busy without a slot", t));
      if (ending && busy[t] && cycle > record_deadline[r])
        fail($sformatf("slot of tag %0d not released in time", t));
      if (ending && !busy[t]) begin
        if (regs_if.slot_busy[record_slot[r]]) fail("slot busy after its tag was released");
        free_record(r);
      end
    end
    for (int d = 0; d < Stripes; d++) begin
      bit must = 1'b0;
      bit may = 1'b0;
      for (int r = 0; r < Records; r++) begin
        if (record_stripe[r] == d && record_state[r] == RecordOwned &&
            cycle >= record_owned_since[r])
          must = 1'b1;
        if (record_stripe[r] == d && (record_state[r] == RecordOwned ||
                                      record_state[r] == RecordEnded))
          may = 1'b1;
      end
      if (must && !regs_if.stripe_busy[d]) fail($sformatf("stripe %0d in use but not busy", d));
      if (regs_if.stripe_busy[d] && !may) fail($sformatf("stripe %0d busy but not in use", d));
    end
    if (mismatch_seen > mismatch_due + mismatch_optional + Records)
      fail("more stripe mismatches than rebuilds that could have one");

    // a rebuilt header only for a rebuild with every peer in
    if (rebuilt_if.header_valid) begin
      int r = tag_record[rebuilt_if.header.tag];
      if (r < 0 || record_state[r] != RecordOwned || record_gen[r] != int'(rebuilt_if.header.gen))
        fail("rebuilt header of no rebuild in progress");
      if (record_expect[r] != ExpectSuccess) fail("rebuilt header of a rebuild that must fail");
      for (int m = 0; m < record_members[r]; m++) begin
        if (!member_lost[r][m] && !member_accumulated[r][m])
          fail($sformatf("rebuilt header before member %0d was accumulated", m));
      end
      if (!rebuilt_if.header.plain || rebuilt_if.header.soft_job || rebuilt_if.header.seed != 0 ||
          rebuilt_if.header.peer.valid || rebuilt_if.header.iterations != 0)
        fail("rebuilt header fields");
    end
  endtask

  // A transfer of the owner that began while its slot was held keeps the slot to
  // its last beat, a first beat in the cycle of the release included.
  task automatic check_release();
    for (int s = 0; s < Slots; s++) begin
      bit busy = regs_if.slot_busy[s];
      bit beat = accumulate_if.valid && int'(accumulate_if.slot) == s &&
          int'(accumulate_if.tag) == slot_tag[s] && int'(accumulate_if.gen) == slot_gen[s];
      if ((inflow_open[s] || (slot_busy_before[s] && beat)) && !busy)
        fail($sformatf("slot %0d free during a transfer of tag %0d", s, slot_tag[s]));
      inflow_open[s] = (inflow_open[s] || (busy && beat)) &&
          !(accumulate_if.valid && accumulate_if.last);
      slot_busy_before[s] = busy;
    end
  endtask

  task automatic observe_directed();
    if (!directed_moving || !accumulate_if.valid || !accumulate_if.last) return;
    directed_moving = 1'b0;
    if (!directed_hold) return;
    if (!regs_if.slot_busy[transfer_now.slot])
      fail("slot free before the last beat of a transfer that began while it was held");
    if (directed_fail) n_release_fail_held++;
    else n_release_kill_held++;
  endtask

  task automatic observe_accept();
    if (accept_if.valid) sample[accept_if.tag] = write_count[accept_if.stripe_index];
  endtask

  task automatic observe_registers();
    int stripe;
    int member;
    if (regs_if.member_read) begin
      stripe = int'(regs_if.member_addr[StripeWidth+MemberWidth-1-:StripeWidth]);
      member = int'(regs_if.member_addr[MemberWidth-1:0]);
      if (desc_known[stripe][member]) begin
        read_check = 1'b1;
        read_expected = ApbDataWidth'({
          DieWidth'(desc_die[stripe][member]), PageAddrWidth'(desc_block[stripe][member])
        });
      end
    end
    if (regs_if.member_write) begin
      stripe = int'(regs_if.member_addr[StripeWidth+MemberWidth-1-:StripeWidth]);
      member = int'(regs_if.member_addr[MemberWidth-1:0]);
      desc_die[stripe][member] = int'(regs_if.wdata[28:24]);
      desc_block[stripe][member] = int'(regs_if.wdata[23:0]);
      desc_known[stripe][member] = 1'b1;
      write_count[stripe] = (write_count[stripe] + 1) & 32'hFFFFFF;
      n_writes++;
    end
    if (regs_if.count_write) begin
      stripe = int'(regs_if.count_index);
      desc_count[stripe] = int'(regs_if.wdata[5:0]);
      write_count[stripe] = (write_count[stripe] + 1) & 32'hFFFFFF;
      n_writes++;
    end
    if (regs_if.page_bits_write) begin
      page_bits = int'(regs_if.wdata[4:0]);
      for (int d = 0; d < Stripes; d++) write_count[d] = (write_count[d] + 1) & 32'hFFFFFF;
      n_writes++;
    end
  endtask

  task automatic observe_requests();
    int r;
    int m;
    int a;
    answer_t answer;
    if (peer_if.req_valid && !peer_if.req_ready) n_req_held++;
    if (!(peer_if.req_valid && peer_if.req_ready)) return;
    if (turn_watch) turn_slots.push_back(int'(peer_if.req_slot));
    r = owner_record(int'(peer_if.req_slot));
    if (r < 0 || record_state[r] != RecordOwned || record_tag[r] != int'(peer_if.req_tag) ||
        record_gen[r] != int'(peer_if.req_gen))
      fail("peer request of no rebuild in progress");
    if (record_killed[r]) fail("peer request after a kill");
    if (peer_if.req_fail) begin
      if (record_expect[r] == ExpectSuccess) fail("rebuild that must succeed ended in failure");
      if ((record_expect[r] == ExpectErased || record_expect[r] == ExpectExhausted) &&
          !record_cause_seen[r])
        fail("rebuild failed before its failing answer");
      case (record_expect[r])
        ExpectEntryMismatch, ExpectLostMismatch: mismatch_due++;
        ExpectErased: n_erased++;
        default: n_exhausted++;
      endcase
      if (transfer_active && transfer_now.record == r && !transfer_now.stale)
        n_fail_while_filling++;
      end_record(r, cycle + ReleaseBound);
      drop_answers(r, 1'b1);
      return;
    end
    if (record_expect[r] == ExpectEntryMismatch) fail("peer read of a descriptor that mismatches");
    m = int'(peer_if.req_member);
    a = int'(peer_if.req_attempt);
    if (m >= record_members[r])
      fail($sformatf("peer read of member %0d of %0d", m, record_members[r]));
    if (member_lost[r][m]) fail("peer read of the lost member");
    if (int'(peer_if.req_die) != member_die[r][m] ||
        int'(peer_if.req_page_addr) != member_page_addr[r][m])
      fail($sformatf(
           "peer read of member %0d at die %0d page %h, model die %0d page %h",
           m,
           peer_if.req_die,
           peer_if.req_page_addr,
           member_die[r][m],
           member_page_addr[r][m]
           ));
    if (a != member_attempts[r][m])
      fail($sformatf("member %0d read at attempt %0d, model %0d", m, a, member_attempts[r][m]));
    if (a > record_attempt_last[r]) fail("peer read past the attempt limit");
    if (member_waiting[r][m] || member_accumulated[r][m]) fail("member read twice at once");
    if (a == 0) begin
      if (m <= record_last_first[r]) fail("first reads out of member order");
      record_last_first[r] = m;
    end else if (!member_retry[r][m]) begin
      fail("retry before a failed attempt");
    end
    if (record_outstanding[r] >= OutstandingMax) fail("more than 8 peer reads outstanding");
    record_outstanding[r]++;
    member_attempts[r][m]++;
    member_waiting[r][m] = 1'b1;
    member_retry[r][m] = 1'b0;
    answer.record = r;
    answer.tag = record_tag[r];
    answer.gen = record_gen[r];
    answer.slot = record_slot[r];
    answer.member = m;
    answer.attempt = a;
    answer.stale = 1'b0;
    answer.due = cycle + rng.range(3, answer_delay_max);
    if (record_expect[r] == ExpectLostMismatch) answer.kind = AnswerClean;
    else if (member_erase_at[r][m] == a) answer.kind = AnswerErased;
    else if (a < member_fails[r][m]) answer.kind = AnswerFail;
    else answer.kind = AnswerClean;
    answers.push_back(answer);
    if (rng.chance(0.5)) begin
      lookup_t l;
      l.record = r;
      l.slot = record_slot[r];
      l.member = m;
      l.due = cycle + rng.range(1, 4);
      lookups.push_back(l);
    end
  endtask

  task automatic observe_outcome();
    int r;
    int m;
    if (!peer_if.outcome_valid) return;
    r = tag_record[peer_if.outcome_tag];
    if (r < 0 || record_state[r] != RecordOwned || record_gen[r] != int'(peer_if.outcome_gen) ||
        record_killed[r])
      return;
    m = int'(peer_if.outcome_member);
    if (!member_waiting[r][m]) return;
    member_waiting[r][m] = 1'b0;
    record_outstanding[r]--;
    if (peer_if.outcome_erased) begin
      record_cause_seen[r] = 1'b1;
    end else if (member_attempts[r][m] > record_attempt_last[r]) begin
      record_cause_seen[r] = 1'b1;
    end else begin
      member_retry[r][m] = 1'b1;
    end
  endtask

  task automatic observe_accumulate();
    int r;
    if (!(accumulate_if.valid && accumulate_if.last)) return;
    if (transfer_now.stale || transfer_now.bogus) return;
    r = transfer_now.record;
    if (record_state[r] != RecordOwned || record_killed[r] || record_gen[r] != transfer_now.gen)
      return;
    member_waiting[r][transfer_now.member] = 1'b0;
    member_accumulated[r][transfer_now.member] = 1'b1;
    record_outstanding[r]--;
  endtask

  task automatic observe_rebuilt();
    int r;
    if (rebuilt_if.header_valid && rebuilt_if.header_ready) begin
      r = tag_record[rebuilt_if.header.tag];
      if (kill_if.valid) fail("sink took a header in a kill cycle");
      record_streaming[r] = 1'b1;
      record_column[r] = 0;
    end
    if (rebuilt_if.data_valid && rebuilt_if.data_ready) begin
      r = -1;
      for (int i = 0; i < Records; i++)
      if (record_streaming[i] && record_state[i] != RecordIdle) r = i;
      if (r < 0) fail("rebuilt column without a header");
      if (rebuilt_if.data != expected[r][record_column[r]*Z+:Z])
        fail($sformatf("rebuilt column %0d differs from the lost member's word", record_column[r]));
      if (rebuilt_if.data_last != (record_column[r] == Columns - 1)) fail("data_last misplaced");
      if (rebuilt_if.corrected != '0) fail("corrected count of a rebuilt word");
      record_column[r]++;
      if (record_column[r] == Columns) begin
        record_streaming[r] = 1'b0;
        if (record_killed[r]) begin
          record_deadline[r] = cycle + 1;
        end else begin
          int members = record_members[r];
          n_success[members==2?0 : members==3?1 : members==32?2 : 3]++;
          if ((members - 1) % 2 == 0) n_even_success++;
          for (int m = 0; m < members; m++) begin
            if (!member_lost[r][m] && member_attempts[r][m] > 1 &&
                member_attempts[r][m] == record_attempt_last[r] + 1)
              n_retry_success++;
          end
          end_record(r, cycle + 1);
        end
      end
    end
  endtask

  task automatic observe_reserve();
    int r;
    if (!reserve_if.valid) return;
    r = reserve_queue[0];
    if (reserve_if.ready) begin
      int slot = int'(reserve_if.grant);
      if (owner_record(slot) >= 0) fail("grant of a slot in use");
      if (kill_if.valid && kill_if.tag == reserve_if.tag && kill_if.gen == reserve_if.gen)
        fail("grant in the cycle of its own kill");
      reserve_queue.pop_front();
      record_state[r] = RecordOwned;
      record_slot[r] = slot;
      slot_tag[slot] = record_tag[r];
      slot_gen[slot] = record_gen[r];
      record_owned_since[r] = cycle + 1;
      record_killed[r] = 1'b0;
      granted_before = 1'b1;
      plan_rebuild(r);
      if (record_attempt_last[r] == 0) n_limit_zero++;
      if (record_attempt_last[r] == 8) n_limit_eight++;
    end else if (!(kill_if.valid && kill_if.tag == reserve_if.tag &&
                   kill_if.gen == reserve_if.gen)) begin
      if (owner_record(0) < 0 || owner_record(1) < 0) fail("reserve refused with a slot free");
      if (record_state[owner_record(
              0
          )] == RecordOwned && record_state[owner_record(
              1
          )] == RecordOwned)
        n_both_busy_waiting++;
    end
  endtask

  task automatic observe_kill();
    int r;
    if (!kill_if.valid) return;
    r = tag_record[kill_if.tag];
    if (r < 0 || record_gen[r] != int'(kill_if.gen)) return;
    case (record_state[r])
      RecordAccepted, RecordReserving: begin
        if (record_state[r] == RecordReserving) n_kill_reserving++;
        free_record(r);
      end
      RecordOwned: begin
        if (record_expect[r] == ExpectEntryMismatch || record_expect[r] == ExpectLostMismatch)
          mismatch_optional++;
        if (record_streaming[r]) n_kill_stream++;
        else if (rebuilt_if.header_valid && rebuilt_if.header.tag == tag_t'(record_tag[r]))
          n_kill_offer++;
        else if (transfer_active && transfer_now.record == r && !transfer_now.stale)
          n_kill_mid_transfer++;
        else n_kill_run++;
        record_killed[r] = 1'b1;
        end_record(r, record_streaming[r] ? cycle + 10 * Columns * RowWait : cycle + ReleaseBound);
        drop_answers(r, 1'b1);
      end
      default: ;
    endcase
  endtask

  // drivers, just after each edge
  always @(posedge clk) begin
    #1;
    cycle++;
    drive();
  end

  task automatic drive();
    int kill_record = -1;
    bit kill_now = 1'b0;
    reserve_if.valid = 1'b0;
    accept_if.valid = 1'b0;
    regs_if.member_read = 1'b0;
    regs_if.member_write = 1'b0;
    regs_if.count_write = 1'b0;
    regs_if.page_bits_write = 1'b0;
    kill_if.valid = 1'b0;
    peer_if.outcome_valid = 1'b0;
    accumulate_if.valid = 1'b0;
    if (!rst_n) return;

    // reset in the middle of a rebuild
    if (rng.chance(p_reset) && owner_record(0) >= 0) begin
      n_resets_mid++;
      for (int r = 0; r < Records; r++) begin
        if (record_state[r] == RecordOwned &&
            (record_expect[r] == ExpectEntryMismatch || record_expect[r] == ExpectLostMismatch))
          mismatch_optional++;
      end
      rst_n = 1'b0;
      reset_cycles = rng.range(1, 4) + 1;
      return;
    end

    // directed case: kill and first beat once only the held word is left
    if (directed && !directed_fail && planned_kill < 0 && held.size() != 0 &&
        !transfer_active && transfers.size() == 0 && answers.size() == 0 &&
        record_state[directed_record] == RecordOwned &&
        record_outstanding[directed_record] == 1) begin
      planned_kill = cycle + 6;
      planned_start = planned_kill + directed_offset;
      directed_hold = directed_offset <= 2;
      directed_formed = 1'b1;
    end

    // output unit: one transfer at a time, one beat a cycle
    if (!transfer_active && held.size() != 0 && cycle == planned_start) begin
      transfer_t t = held.pop_front();
      int r = t.record;
      t.stale = record_state[r] != RecordOwned || record_killed[r];
      start_transfer(t);
      directed_moving = 1'b1;
    end
    if (!transfer_active) begin
      foreach (transfers[i]) begin
        if (transfers[i].due <= cycle) begin
          start_transfer(transfers[i]);
          transfers.delete(i);
          break;
        end
      end
    end
    if (transfer_active) begin
      accumulate_if.valid = 1'b1;
      accumulate_if.tag = tag_t'(transfer_now.tag);
      accumulate_if.gen = gen_t'(transfer_now.gen);
      accumulate_if.slot = rebuild_slot_t'(transfer_now.slot);
      accumulate_if.member = member_t'(transfer_now.member);
      accumulate_if.data = transfer_word[transfer_beat*StreamWidth+:StreamWidth];
      accumulate_if.last = transfer_beat == Beats - 1;
      if (transfer_beat == kill_beat && !transfer_now.stale &&
          record_state[transfer_now.record] == RecordOwned &&
          !record_killed[transfer_now.record]) begin
        kill_now = 1'b1;
        kill_record = transfer_now.record;
      end
      transfer_beat++;
      if (transfer_beat == Beats) transfer_active = 1'b0;
    end else begin
      accumulate_if.data = StreamWidth'(rng.next());
      accumulate_if.tag  = tag_t'(rng.next());
    end

    if (directed && cycle == planned_kill && record_state[directed_record] == RecordOwned) begin
      kill_now = 1'b1;
      kill_record = directed_record;
    end

    // The first rebuild holds its first peer request, or its req_fail, from
    // the first cycle on offer, and is killed offset cycles later.
    if (withdraw && !withdraw_again && withdraw_record >= 0 &&
        record_state[withdraw_record] == RecordOwned && !record_killed[withdraw_record]) begin
      if (!withdraw_fail || (peer_if.req_valid && peer_if.req_fail)) withdraw_hold = 1'b1;
      if (withdraw_hold && withdraw_kill_at < 0 && peer_if.req_valid)
        withdraw_kill_at = cycle + withdraw_offset;
    end
    if (withdraw && cycle == withdraw_kill_at) begin
      kill_now = 1'b1;
      kill_record = withdraw_record;
    end

    // random kills of requests, of rebuilt words, and of tags that hold nothing
    if (!kill_now && rng.chance(p_kill)) begin
      int r = rng.range(0, Records - 1);
      if (record_state[r] != RecordIdle && record_state[r] != RecordEnded) begin
        kill_now = 1'b1;
        kill_record = r;
      end else begin
        kill_if.valid = 1'b1;
        kill_if.tag   = tag_t'(StaleTag);
        kill_if.gen   = gen_t'(rng.next());
        n_kill_other++;
      end
    end
    if (!kill_now && p_kill > 0.0 && rng.chance(0.08)) begin
      for (int r = 0; r < Records; r++) begin
        if (record_state[r] == RecordOwned && !record_killed[r] && (record_streaming[r] ||
            (rebuilt_if.header_valid && rebuilt_if.header.tag == tag_t'(record_tag[r])))) begin
          kill_now = 1'b1;
          kill_record = r;
        end
      end
    end
    if (kill_now) begin
      kill_if.valid = 1'b1;
      kill_if.tag   = tag_t'(record_tag[kill_record]);
      kill_if.gen   = gen_t'(record_gen[kill_record]);
    end

    // peer outcomes, one a cycle, and clean words toward the output unit
    foreach (answers[i]) begin
      if (answers[i].due <= cycle && answers[i].kind == AnswerClean) begin
        transfer_t t;
        t.record = answers[i].record;
        t.tag = answers[i].tag;
        t.gen = answers[i].gen;
        t.slot = answers[i].slot;
        t.member = answers[i].member;
        t.stale = answers[i].stale;
        t.bogus = 1'b0;
        t.due = cycle;
        if (directed && t.record == directed_record && held.size() == 0 && !t.stale)
          held.push_back(t);
        else transfers.push_back(t);
        answers.delete(i);
        break;
      end
    end
    foreach (answers[i]) begin
      if (answers[i].due <= cycle && answers[i].kind != AnswerClean) begin
        peer_if.outcome_valid = 1'b1;
        peer_if.outcome_tag = tag_t'(answers[i].tag);
        peer_if.outcome_gen = gen_t'(answers[i].gen);
        peer_if.outcome_slot = rebuild_slot_t'(answers[i].slot);
        peer_if.outcome_member = member_t'(answers[i].member);
        peer_if.outcome_erased = answers[i].kind == AnswerErased;
        if (answers[i].stale) n_stale_outcomes++;
        answers.delete(i);
        break;
      end
    end
    if (rng.chance(p_bogus) && transfers.size() < 4) begin
      transfer_t t;
      t.record = -1;
      t.tag = StaleTag;
      t.gen = int'(rng.below(16));
      t.slot = rng.range(0, Slots - 1);
      t.member = rng.range(0, Members - 1);
      t.stale = 1'b0;
      t.bogus = 1'b1;
      t.due = cycle;
      transfers.push_back(t);
    end

    // sequencer reserve, oldest first
    for (int r = 0; r < Records; r++) begin
      if (record_state[r] == RecordAccepted && record_reserve_at[r] <= cycle) begin
        record_state[r] = RecordReserving;
        reserve_queue.push_back(r);
      end
    end
    if (reserve_queue.size() != 0) begin
      int r = reserve_queue[0];
      reserve_if.valid = 1'b1;
      reserve_if.tag = tag_t'(record_tag[r]);
      reserve_if.gen = gen_t'(record_gen[r]);
      reserve_if.die = DieWidth'(record_die[r]);
      reserve_if.page_addr = PageAddrWidth'(record_page_addr[r]);
      reserve_if.page_type = PageTypeWidth'(record_page_type[r]);
      reserve_if.stripe_index = stripe_t'(record_stripe[r]);
      if (record_aim[r] == AimGrantCycleWrite && !record_write_done[r] &&
          regs_if.slot_busy != '1 && !kill_now && stripe_free(
              record_stripe[r]
          )) begin
        drive_count_write(record_stripe[r], desc_count[record_stripe[r]]);
        record_write_done[r] = 1'b1;
      end
    end

    // new read command
    if (directed_request) begin
      new_request();
      directed_request = 1'b0;
    end else if (turn_requests > 0) begin
      int active = active_records();
      new_request();
      if (active_records() > active) turn_requests--;
    end else if (!quiet && rng.chance(p_request) && active_records() < Records) begin
      new_request();
    end

    // register traffic
    drive_registers();

    // readies and lookups
    peer_if.req_ready = rng.chance(p_req_ready) && !withdraw_hold;
    if (directed && directed_fail && peer_if.req_valid && peer_if.req_fail) begin
      if (planned_fail < 0 && held.size() != 0) begin
        planned_fail = cycle + 4;
        planned_start = planned_fail + 1 + directed_offset;
        directed_hold = directed_offset <= 0;
        directed_formed = 1'b1;
      end else if (planned_fail < 0 && !clean_pending(directed_record)) begin
        planned_fail = cycle;
      end
      peer_if.req_ready = cycle == planned_fail;
    end
    rebuilt_if.header_ready = rng.chance(p_header_ready) && !kill_if.valid;
    rebuilt_if.data_ready = rng.chance(p_data_ready);
    peer_if.lookup_slot = rebuild_slot_t'(rng.next());
    peer_if.lookup_member = member_t'(rng.next());
    foreach (lookups[i]) begin
      if (lookups[i].due <= cycle) begin
        int r = lookups[i].record;
        if (record_state[r] == RecordOwned && record_slot[r] == lookups[i].slot) begin
          peer_if.lookup_slot = rebuild_slot_t'(lookups[i].slot);
          peer_if.lookup_member = member_t'(lookups[i].member);
          lookup_pending = 1'b1;
          lookup_pending_die = member_die[r][lookups[i].member];
          lookup_pending_page_addr = member_page_addr[r][lookups[i].member];
        end
        lookups.delete(i);
        break;
      end
    end

    // idle flag of the context manager
    config_if.idle = active_records() == 0 && kill_if.busy == '0;
  endtask

  task automatic start_transfer(transfer_t t);
    transfer_now = t;
    transfer_active = 1'b1;
    transfer_beat = 0;
    kill_beat = -1;
    if (t.bogus) transfer_word = random_word();
    else transfer_word = words[t.record][t.member];
    if (t.stale) n_stale_transfers++;
    if (t.bogus) n_bogus_transfers++;
    if (!t.stale && !t.bogus && rng.chance(p_mid_kill)) kill_beat = rng.range(0, Beats - 1);

    // an ended request whose slot is still held keeps it through this transfer
    if (!t.bogus && record_state[t.record] == RecordEnded && record_tag[t.record] == t.tag &&
        record_gen[t.record] == t.gen && slot_busy_before[t.slot] && slot_tag[t.slot] == t.tag &&
        slot_gen[t.slot] == t.gen && record_deadline[t.record] < cycle + Beats + 8)
      record_deadline[t.record] = cycle + Beats + 8;
  endtask

  function automatic bit clean_pending(int r);
    foreach (answers[i]) begin
      if (answers[i].record == r && answers[i].kind == AnswerClean && !answers[i].stale)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic new_request();
    int r = -1;
    int tag = -1;
    int stripe;
    int target;
    int mask;
    int count;
    for (int i = 0; i < Records; i++) if (record_state[i] == RecordIdle) r = i;
    for (int t = 0; t < TagCount - 1; t++) begin
      int pick = withdraw ? withdraw_tag : rng.range(0, TagCount - 2);
      if (tag_record[pick] < 0 && !kill_if.busy[pick]) begin
        tag = pick;
        break;
      end
    end
    if (r < 0 || tag < 0) return;
    tag_record[tag] = r;
    tag_gen[tag] = (tag_gen[tag] + 1) % 16;
    record_tag[r] = tag;
    record_gen[r] = tag_gen[tag];
    record_state[r] = RecordAccepted;
    record_reserve_at[r] = cycle + rng.range(1, 40);
    record_killed[r] = 1'b0;
    record_streaming[r] = 1'b0;
    record_write_done[r] = 1'b0;
    record_page_type[r] = rng.range(0, 7);
    case (rng.range(
        0, 19
    ))
      0: record_aim[r] = AimLostNone;
      1: record_aim[r] = AimLostTwo;
      2: record_aim[r] = AimWriteAfterAccept;
      3: record_aim[r] = AimGrantCycleWrite;
      default: record_aim[r] = AimGood;
    endcase
    stripe = rng.chance(0.6) ? rng.range(0, 2) : rng.range(0, Stripes - 1);
    if (Z > 128 && stripe == 2 && rng.chance(0.5)) stripe = rng.range(0, 1);
    if (record_aim[r] == AimLostTwo) stripe = rng.range(3, 4);
    if (directed) begin
      record_aim[r] = AimGood;
      stripe = 1;
      directed_record = r;
    end
    if (turn) begin
      record_aim[r] = AimGood;
      stripe = 2;
    end
    if (withdraw) begin
      record_aim[r] = AimGood;
      stripe = 1;
      withdraw_record = r;
    end
    record_stripe[r] = stripe;
    count = desc_count[stripe];
    count = count < 1 ? 1 : count > 32 ? 32 : count;
    mask = mask_of(page_bits);
    target = record_aim[r] == AimLostTwo ? rng.range(0, 1) : rng.range(0, count - 1);
    if (withdraw && withdraw_again) target = withdraw_member;
    record_die[r] = desc_die[stripe][target];
    record_page_addr[r] = (desc_block[stripe][target] & ~mask & 32'hFFFFFF) |
        int'(rng.next() & 64'hFFFFFF) & mask;
    if (record_aim[r] == AimLostNone) begin
      if (mask != 32'hFFFFFF && rng.chance(0.5))
        record_page_addr[r] = record_page_addr[r] ^ (1 << rng.range($clog2(mask + 1), 23));
      else record_die[r] = (record_die[r] + 1) % 32;
    end
    accept_if.valid = 1'b1;
    accept_if.tag = tag_t'(tag);
    accept_if.stripe_index = stripe_t'(stripe);
  endtask

  task automatic drive_registers();
    if (regs_if.count_write) return;
    if (page_bits_wanted >= 0 && !any_slot_busy()) begin
      regs_if.page_bits_write = 1'b1;
      regs_if.wdata = ApbDataWidth'(page_bits_wanted) | (ApbDataWidth'(rng.next()) << 5);
      page_bits_wanted = -1;
      page_bits_kept_until = cycle + 2000;
      return;
    end

    // setup writes first
    if (setup_stripe.size() != 0) begin
      int stripe = setup_stripe[0];
      if (stripe_free(stripe)) begin
        if (setup_member[0] < 0) drive_count_write(stripe, setup_value[0]);
        else drive_member_write(stripe, setup_member[0], setup_value[0], setup_block[0]);
        void'(setup_stripe.pop_front());
        void'(setup_member.pop_front());
        void'(setup_value.pop_front());
        void'(setup_block.pop_front());
        return;
      end
    end

    // a write between the accept and the grant
    for (int r = 0; r < Records; r++) begin
      if (record_state[r] == RecordAccepted && record_aim[r] == AimWriteAfterAccept &&
          !record_write_done[r] && stripe_free(
              record_stripe[r]
          )) begin
        int m = rng.range(0, Members - 1);
        drive_member_write(record_stripe[r], m, desc_die[record_stripe[r]][m],
                           desc_block[record_stripe[r]][m]);
        record_write_done[r] = 1'b1;
        return;
      end
    end
    if (!rng.chance(p_write)) return;
    case (rng.range(
        0, 9
    ))
      0, 1, 2, 3: begin
        int stripe = rng.range(0, Stripes - 1);
        int member = rng.range(0, Members - 1);
        regs_if.member_read = 1'b1;
        regs_if.member_addr = {stripe_t'(stripe), member_t'(member)};
      end
      4, 5: begin
        int stripe = rng.range(0, Stripes - 1);
        if (stripe_free(stripe)) begin
          int m = rng.range(0, Members - 1);
          drive_member_write(stripe, m, desc_die[stripe][m], desc_block[stripe][m]);
        end else begin
          n_refused_writes++;
        end
      end
      6: begin
        int stripe = rng.range(0, Stripes - 1);
        if (stripe_free(stripe)) plan_layout(stripe, rng.chance(0.5));
        else n_refused_writes++;
      end
      7: begin
        if (!any_slot_busy() && cycle > page_bits_kept_until) begin
          regs_if.page_bits_write = 1'b1;
          regs_if.wdata = ApbDataWidth'(rng.chance(0.5) ? rng.range(25, 31) : rng.range(0, 24)) |
              (ApbDataWidth'(rng.next()) << 5);
        end else begin
          n_refused_writes++;
        end
      end
      default: ;
    endcase
  endtask

  // The reset is held for reset_cycles - 1 edges, then the model forgets
  // everything but the member words.
  always @(posedge clk) begin
    #2;
    if (!rst_n && reset_cycles > 0) begin
      reset_cycles--;
      if (reset_cycles == 0) begin
        model_reset();
        for (int d = 0; d < Stripes; d++) plan_layout(d, rng.chance(0.3));
        rst_n = 1'b1;
      end
    end
  end

  task automatic wait_idle(int limit);
    int waited = 0;
    quiet = 1'b1;
    while (active_records() != 0 || transfers.size() != 0 || transfer_active ||
           setup_stripe.size() != 0) begin
      @(negedge clk);
      waited++;
      if (waited > limit) fail("requests did not drain");
    end
    repeat (20) @(negedge clk);
    quiet = 1'b0;
  endtask

  task automatic set_config(int peer, int entries_low, int entries_high);
    peer_retries = peer;
    config_if.cfg.peer_retries = PeerRetryWidth'(peer);
    for (int p = 0; p < 7; p++) begin
      retry_entries[p] = rng.range(entries_low, entries_high);
      config_if.cfg.retry_entries[p] = RetryEntryWidth'(retry_entries[p]);
    end
  endtask

  // One rebuild on a stripe of three members with one peer word held back. In
  // the failure case the req_fail is taken four cycles after it is offered,
  // and the held word's first beat comes offset cycles after the next cycle,
  // the first in which the slot can go. In the kill case the kill comes once
  // only the held word is missing, and the first beat comes offset cycles
  // after it. The output unit sends the first beat of a transfer it started
  // before a kill up to two cycles after the kill, so offsets up to 2 hold the
  // slot there.
  task automatic release_case(bit by_kill, int offset);
    int waited = 0;
    string cause = by_kill ? "kill" : "failure";
    phase = $sformatf("release after a %s, first beat at %0d", cause, offset);
    directed_fail = !by_kill;
    directed_offset = offset;
    directed_record = -1;
    directed_formed = 1'b0;
    directed_hold = 1'b0;
    directed_moving = 1'b0;
    planned_start = -1;
    planned_kill = -1;
    planned_fail = -1;
    held.delete();
    directed_request = 1'b1;
    do begin
      @(negedge clk);
      waited++;
      if (waited > 100 * Beats + 1000) fail("directed case did not finish");
    end while (directed_request || active_records() != 0 || held.size() != 0 || transfer_active ||
               transfers.size() != 0);
    repeat (4) @(negedge clk);
    if (!directed_formed) fail("directed case found no held word");
  endtask

  // Two rebuilds of 32 members, with the peer requests held until both member
  // walks are done. Both slots then have a request in every cycle of the
  // first 16, so the request register must take them in turn.
  task automatic turn_case();
    int waited = 0;
    phase = "peer requests of both slots";
    quiet = 1'b1;
    turn = 1'b1;
    p_req_ready = 0.0;
    turn_slots.delete();
    turn_requests = 2;
    do begin
      @(negedge clk);
      waited++;
      if (waited > 2000) fail("two rebuilds did not both take a slot");
    end while (turn_requests != 0 || active_records() != owned_records());
    repeat (4 * Members + 40) @(negedge clk);
    turn_watch = 1'b1;
    p_req_ready = 1.0;
    waited = 0;
    while (turn_slots.size() < 2 * OutstandingMax) begin
      @(negedge clk);
      waited++;
      if (waited > 200) fail("both slots did not issue 16 peer requests");
    end
    turn_watch = 1'b0;
    for (int i = 1; i < turn_slots.size(); i++) begin
      if (turn_slots[i] == turn_slots[i-1])
        fail($sformatf(
             "peer requests %0d and %0d both from slot %0d with both slots waiting",
             i - 1,
             i,
             turn_slots[i]
             ));
    end
    wait_idle(400 * Beats);
    turn = 1'b0;
  endtask

  // A peer request, or the req_fail of a failed slot, is held on offer while
  // its owner is killed. The tag then asks again with the same generation, as
  // after a wrap, with its first peer as the lost member, so the held read is
  // one that the new owner never makes. The new owner must run to its rebuilt
  // word.
  task automatic withdraw_case(bit failed, int offset);
    int waited = 0;
    int r;
    int gen;
    int first;
    int held_member;
    int successes = n_success[0] + n_success[1] + n_success[2] + n_success[3];
    string kind = failed ? "req_fail" : "peer request";
    phase = $sformatf("%s held at a kill %0d cycles after it came", kind, offset);
    withdraw_fail = failed;
    withdraw_offset = offset;
    withdraw_again = 1'b0;
    withdraw_hold = 1'b0;
    withdraw_record = -1;
    withdraw_kill_at = -1;
    do
      withdraw_tag = rng.range(0, TagCount - 2);
    while (tag_record[withdraw_tag] >= 0 || kill_if.busy[withdraw_tag]);
    directed_request = 1'b1;

    // first rebuild up to the kill
    do begin
      @(negedge clk);
      if (++waited > 100 * Beats + 1000) fail("no request held on offer at a kill");
    end while (withdraw_kill_at < 0 || cycle < withdraw_kill_at);
    r   = withdraw_record;
    gen = record_gen[r];
    if (!kill_if.valid || int'(kill_if.tag) != withdraw_tag || int'(kill_if.gen) != gen)
      fail("kill of the first rebuild not driven");
    if (!peer_if.req_valid || peer_if.req_ready || peer_if.req_fail != failed ||
        int'(peer_if.req_tag) != withdraw_tag || int'(peer_if.req_gen) != gen)
      fail("held request of the first rebuild not on offer at its kill");
    held_member = int'(peer_if.req_member);
    withdraw_member = 0;
    while (member_lost[r][withdraw_member]) withdraw_member++;

    // withdrawn in the next cycle, and busy falls
    waited = 0;
    do begin
      @(negedge clk);
      if (peer_if.req_valid) fail("peer request on offer after the kill of its owner");
      if (++waited > ReleaseBound) fail("tag busy too long after its kill");
    end while (kill_if.busy[withdraw_tag]);

    // same tag and generation, and nothing on offer before its own first read
    withdraw_again = 1'b1;
    tag_gen[withdraw_tag] = (gen + 15) % 16;
    directed_request = 1'b1;
    waited = 0;
    do begin
      @(negedge clk);
      if (++waited > 1000) fail("repeated request issued no peer read");
    end while (!peer_if.req_valid);
    r = tag_record[withdraw_tag];
    if (r < 0 || record_state[r] != RecordOwned || record_gen[r] != gen)
      fail("peer request before the repeated request took a slot");
    if (!failed && !member_lost[r][held_member]) fail("held read is also a read of the repeat");
    first = 0;
    while (member_lost[r][first]) first++;
    if (peer_if.req_fail || int'(peer_if.req_tag) != withdraw_tag ||
        int'(peer_if.req_gen) != gen || int'(peer_if.req_member) != first ||
        peer_if.req_attempt != '0 || int'(peer_if.req_die) != member_die[r][first] ||
        int'(peer_if.req_page_addr) != member_page_addr[r][first])
      fail($sformatf(
           "first request of the repeat is %0s member %0d attempt %0d, model member %0d",
           peer_if.req_fail ? "a req_fail for" : "a read of",
           peer_if.req_member,
           peer_if.req_attempt,
           first
           ));
    withdraw_hold = 1'b0;

    waited = 0;
    while (active_records() != 0 || transfers.size() != 0 || transfer_active) begin
      @(negedge clk);
      if (++waited > 100 * Beats + 1000) fail("repeated request did not finish");
    end
    if (n_success[0] + n_success[1] + n_success[2] + n_success[3] != successes + 1)
      fail("repeated request ended without its rebuilt word");
    if (failed) n_withdrawn_fails++;
    else n_withdrawn_reads++;
    repeat (4) @(negedge clk);
  endtask

  task automatic run_phase(string name, int requests_needed);
    int start = start_seen;
    phase = name;
    while (start_seen - start < requests_needed) @(negedge clk);
    wait_idle(400 * Beats);
  endtask

  initial begin
    int seed;
    int scale;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = new(longint'(seed) * 1000 + longint'(Z));
    scale = Z > 128 ? 2 : 3;
    cycle = 0;
    page_bits_kept_until = 0;
    phase = "reset";
    config_if.cfg = '0;
    config_if.busy_count = '0;
    config_if.idle = 1'b1;
    reserve_if.valid = 1'b0;
    accept_if.valid = 1'b0;
    regs_if.member_read = 1'b0;
    regs_if.member_write = 1'b0;
    regs_if.count_write = 1'b0;
    regs_if.page_bits_write = 1'b0;
    regs_if.wdata = '0;
    regs_if.member_addr = '0;
    regs_if.count_index = '0;
    kill_if.valid = 1'b0;
    peer_if.outcome_valid = 1'b0;
    peer_if.req_ready = 1'b0;
    accumulate_if.valid = 1'b0;
    rebuilt_if.header_ready = 1'b0;
    rebuilt_if.data_ready = 1'b0;
    for (int t = 0; t < TagCount; t++) tag_gen[t] = 0;
    for (int d = 0; d < Stripes; d++) for (int m = 0; m < Members; m++) desc_known[d][m] = 1'b0;
    model_reset();
    set_config(2, 3, 3);
    for (int d = 0; d < Stripes; d++) plan_layout(d, 1'b1);
    quiet = 1'b1;
    p_request = 0.05;
    p_req_ready = 0.8;
    p_header_ready = 0.5;
    p_data_ready = 0.9;
    p_kill = 0.0;
    p_mid_kill = 0.0;
    p_write = 0.0;
    p_stale = 0.0;
    p_bogus = 0.0;
    p_failure = 0.3;
    p_reset = 0.0;
    answer_delay_max = 40;
    repeat (4) @(posedge clk);
    #2;
    rst_n = 1'b1;
    while (setup_stripe.size() != 0) @(negedge clk);
    quiet = 1'b0;

    // rebuilds and member failures alone
    run_phase("rebuilds", 60 * scale);

    // register traffic and stale answers beside the rebuilds
    p_write = 0.05;
    p_stale = 0.5;
    p_bogus = 0.002;
    p_req_ready = 0.4;
    p_data_ready = 0.6;
    answer_delay_max = 120;
    set_config(rng.range(9, 15), 0, 15);
    page_bits_wanted = rng.range(25, 31);
    run_phase("register traffic", 60 * scale);

    // kills anywhere, in transfers too
    p_kill = 0.002;
    p_mid_kill = 0.15;
    p_write = 0.02;
    set_config(8, 8, 15);
    page_bits_wanted = rng.range(0, 24);
    p_header_ready   = 0.2;
    run_phase("kills", 80 * scale);

    // resets in the middle of a rebuild
    p_reset   = 0.0005;
    p_request = 0.1;
    set_config(rng.range(0, 4), 0, 8);
    run_phase("resets", 60 * scale);
    p_reset = 0.0;
    wait_idle(400 * Beats);

    // a transfer whose first beat falls around the release of its slot
    p_write = 0.0;
    p_stale = 0.0;
    p_bogus = 0.0;
    p_failure = 0.0;
    p_kill = 0.0;
    p_mid_kill = 0.0;
    p_req_ready = 1.0;
    answer_delay_max = 30;
    set_config(0, 0, 0);
    quiet = 1'b1;
    directed = 1'b1;
    for (int round = 0; round < 2; round++) begin
      for (int offset = -3; offset <= 3; offset++) begin
        release_case(1'b0, offset);
        release_case(1'b1, offset);
      end
    end
    directed = 1'b0;
    turn_case();

    // peer requests and failures held on offer at a kill of their owner
    quiet = 1'b1;
    withdraw = 1'b1;
    for (int offset = 0; offset <= 3; offset++) begin
      withdraw_case(1'b0, offset);
      withdraw_case(1'b1, offset);
    end
    withdraw = 1'b0;

    phase = "coverage";
    if (mismatch_seen < mismatch_due || mismatch_seen > mismatch_due + mismatch_optional)
      fail($sformatf(
           "%0d stripe mismatch events, %0d due and %0d more possible",
           mismatch_seen,
           mismatch_due,
           mismatch_optional
           ));
    need("rebuilds of 2 members", n_success[0], 5);
    need("rebuilds of 3 members", n_success[1], 5);
    need("rebuilds of 32 members", n_success[2], 2);
    need("rebuilds of other sizes", n_success[3], 3);
    need("rebuilds with an even count of peers", n_even_success, 5);
    need("mismatches at entry on the member count", n_entry_count, 3);
    need("mismatches at entry on the write count", n_entry_sample, 3);
    need("mismatches at entry on a write in the grant cycle", n_entry_grant_write, 2);
    need("mismatches on no lost member", n_lost_none, 2);
    need("mismatches on two lost members", n_lost_two, 2);
    need("rebuilds failed on an erased member", n_erased, 2);
    need("rebuilds failed on used-up retries", n_exhausted, 2);
    need("members taken at their last attempt", n_retry_success, 3);
    need("rebuilds without retries", n_limit_zero, 3);
    need("rebuilds with eight retries", n_limit_eight, 1);
    need("kills while reserving", n_kill_reserving, 1);
    need("kills while collecting", n_kill_run, 3);
    need("kills in a transfer", n_kill_mid_transfer, 3);
    need("kills on a rebuilt word on offer", n_kill_offer, 1);
    need("kills of tags without a slot", n_kill_other, 3);
    need("stale outcomes", n_stale_outcomes, 3);
    need("stale transfers", n_stale_transfers, 3);
    need("transfers of no owner", n_bogus_transfers, 3);
    need("refused register writes", n_refused_writes, 5);
    need("register writes", n_writes, 600);
    need("member words read back", n_reads_checked, 50);
    need("member lookups", n_lookups, 50);
    need("cycles of a request waiting on two busy slots", n_both_busy_waiting, 10);
    need("kills of a rebuilt word in its stream", n_kill_stream, 1);
    need("resets in a rebuild", n_resets_mid, 2);
    need("held peer requests", n_req_held, 50);
    need("page bits above 24", n_page_bits_clamped, 1);
    need("failures with a transfer under way", n_fail_while_filling, 1);
    need("failures held by a transfer from the release cycle back", n_release_fail_held, 8);
    need("kills held by a transfer started before them", n_release_kill_held, 12);
    need("peer reads withdrawn at a kill", n_withdrawn_reads, 4);
    need("failures withdrawn at a kill", n_withdrawn_fails, 4);
    $display("rbd_unit Z=%0d: %0d/%0d/%0d/%0d rebuilt (2, 3, 32, other members), %0d mismatches,",
             Z, n_success[0], n_success[1], n_success[2], n_success[3], mismatch_seen);
    $display("  %0d erased, %0d out of retries, %0d kills in transfers, %0d in streams, %0d resets",
             n_erased, n_exhausted, n_kill_mid_transfer, n_kill_stream, n_resets_mid);
    if (errors == 0) $display("rbd_unit Z=%0d: PASS", Z);
    $finish;
  end

  // a stuck run fails
  initial begin
    #(64'd2000000000);
    fail("time limit");
  end

endmodule

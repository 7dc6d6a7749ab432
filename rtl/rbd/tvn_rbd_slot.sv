module tvn_rbd_slot
  import tvn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                        grant,
    input tag_t                        grant_tag,
    input gen_t                        grant_gen,
    input logic    [     DieWidth-1:0] grant_die,
    input logic    [PageAddrWidth-1:0] grant_page_addr,
    input logic    [PageTypeWidth-1:0] grant_page_type,
    input stripe_t                     grant_stripe,

    input logic kill_valid,
    input tag_t kill_tag,
    input gen_t kill_gen,
    input logic [PeerRetryWidth-1:0] peer_retries,
    input logic [6:0][RetryEntryWidth-1:0] retry_entries,

    input logic [StripeCount-1:0][MemberCountWidth-1:0] member_count,
    input logic [PageBitsWidth-1:0] page_bits,
    input logic [StripeCount-1:0] descriptor_write,
    input logic sample_equal,

    output logic fetch_request,
    output logic [StripeWidth+MemberWidth-1:0] fetch_addr,
    input logic fetch_grant,
    input logic fetch_valid,
    input logic [DieWidth-1:0] fetch_die,
    input logic [PageAddrWidth-1:0] fetch_block,

    output logic candidate_valid,
    output logic candidate_fail,
    output member_t candidate_member,
    output logic [DieWidth-1:0] candidate_die,
    output logic [PageAddrWidth-1:0] candidate_page_addr,
    output logic [RetryEntryWidth-1:0] candidate_attempt,
    input logic candidate_load,
    input logic fail_taken,

    input logic outcome_valid,
    input tag_t outcome_tag,
    input gen_t outcome_gen,
    input member_t outcome_member,
    input logic outcome_erased,

    input logic filling,
    input logic accepting,
    input logic done_valid,
    input member_t done_member,

    input logic port_valid,
    input logic port_here,
    input tag_t port_tag,
    input gen_t port_gen,
    input logic port_last,

    input logic header_taken,
    input logic stream_done,

    input member_t lookup_member,
    output logic [DieWidth-1:0] lookup_die,
    output logic [PageAddrWidth-1:0] lookup_page_addr,

    output logic owned,
    output logic running,
    output logic offer,
    output logic even,
    output logic kill_hit,
    output logic mismatch,
    output tag_t owner_tag,
    output gen_t owner_gen,
    output stripe_t stripe,
    output logic [MembersMax-1:0] member_issued
);

  localparam int unsigned OutstandingWidth = $clog2(ReadsInFlightMax + 1);
  localparam int unsigned LostWidth = 2;

  typedef enum logic [2:0] {
    SlotFree,
    SlotEntry,
    SlotRun,
    SlotFail,
    SlotOffer,
    SlotStream,
    SlotDrain,
    SlotRelease
  } slot_state_e;

  typedef enum logic [2:0] {
    MemberEmpty,
    MemberPending,
    MemberIssued,
    MemberRetry,
    MemberAccumulated,
    MemberLost
  } member_state_e;

  function automatic logic [RetryEntryWidth-1:0] clamp_retries(
      input logic [RetryEntryWidth-1:0] value);
    return value > RetryEntryWidth'(RetryEntriesMax) ? RetryEntryWidth'(RetryEntriesMax) : value;
  endfunction

  // request and descriptor
  slot_state_e state;
  logic [DieWidth-1:0] request_die;
  logic [PageAddrWidth-1:0] request_page_addr;
  logic [PageTypeWidth-1:0] request_page_type;
  logic [MemberCountWidth-1:0] members;
  logic [PageAddrWidth-1:0] block_mask;
  logic [RetryEntryWidth-1:0] attempt_last;

  // member table
  member_state_e member_state[MembersMax];
  logic [RetryEntryWidth-1:0] member_attempt[MembersMax];
  logic [DieWidth-1:0] member_die[MembersMax];
  logic [PageAddrWidth-1:0] member_page_addr[MembersMax];

  // walk and counts
  logic [MemberCountWidth-1:0] fetch_next;
  member_t fetch_member;
  logic [LostWidth-1:0] lost_count;
  logic [OutstandingWidth-1:0] outstanding;
  logic [MemberCountWidth-1:0] accumulated;
  logic fail_offered;
  logic inflow_open;

  logic [MemberCountWidth-1:0] entry_count;
  logic [PageBitsWidth-1:0] entry_page_bits;
  logic [PageAddrWidth-1:0] entry_mask;
  logic [RetryEntryWidth-1:0] entry_entries;
  logic [RetryEntryWidth-1:0] entry_retries;
  logic entry_mismatch;
  logic fetch_result;
  logic fetch_lost;
  logic walk_done;
  logic lost_mismatch;
  logic stop_mismatch;
  logic outcome_hit;
  logic outcome_retry;
  logic outcome_fail;
  logic done_hit;
  logic complete;
  logic inflow_beat;
  logic moving;
  logic [MembersMax-1:0] issuable;
  logic [BitSearchIndexWidth:0] lowest;
  member_t pick;

  // entry checks, on the registered request
  assign entry_count = member_count[stripe];
  assign entry_page_bits = page_bits > PageBitsWidth'(PageAddrWidth) ?
      PageBitsWidth'(PageAddrWidth) : page_bits;
  assign entry_mask = PageAddrWidth'((64'd1 << entry_page_bits) - 64'd1);
  assign entry_entries = request_page_type < PageTypeWidth'(7) ? clamp_retries(
      retry_entries[request_page_type]
  ) : '0;
  assign entry_retries = clamp_retries(peer_retries);
  assign entry_mismatch = entry_count < MemberCountWidth'(MembersMin) ||
      entry_count > MemberCountWidth'(MembersMax) || !sample_equal || descriptor_write[stripe];

  assign kill_hit = kill_valid && owner_tag == kill_tag && owner_gen == kill_gen &&
      (state == SlotEntry || state == SlotRun || state == SlotFail || state == SlotOffer);

  // member walk, one descriptor word per fetch
  assign fetch_request = state == SlotRun && fetch_next != members && !stop_mismatch;
  assign fetch_addr = {stripe, MemberWidth'(fetch_next)};
  assign fetch_result = fetch_valid && state == SlotRun;
  assign fetch_lost = fetch_die == request_die &&
      ((fetch_block ^ request_page_addr) & ~block_mask) == '0;
  assign walk_done = fetch_next == members && !fetch_valid;

  // A write that reaches the descriptor after the grant also ends the
  // rebuild, because the register block may have checked stripe_busy before
  // the slot was taken.
  assign lost_mismatch = lost_count >= LostWidth'(2) || (walk_done && lost_count == '0);
  assign stop_mismatch = lost_mismatch || descriptor_write[stripe];

  // answers of issued members
  assign outcome_hit = outcome_valid && state == SlotRun && owner_tag == outcome_tag &&
      owner_gen == outcome_gen && member_state[outcome_member] == MemberIssued;
  assign outcome_fail = outcome_hit &&
      (outcome_erased || member_attempt[outcome_member] >= attempt_last);
  assign outcome_retry = outcome_hit && !outcome_fail;
  assign done_hit = done_valid && state == SlotRun;

  assign complete = walk_done && lost_count == LostWidth'(1) &&
      accumulated == members - 1'b1 && !filling && !accepting;

  // next member to issue, retries and first reads alike, lowest first
  for (genvar m = 0; m < MembersMax; m++) begin : g_member_flags
    assign issuable[m] = member_state[m] == MemberPending || member_state[m] == MemberRetry;
    assign member_issued[m] = member_state[m] == MemberIssued;
  end

  assign lowest = lowest_set_bit(BitSearchWidth'(issuable));
  assign pick   = member_t'(lowest[BitSearchIndexWidth-1:0]);

  always_comb begin
    candidate_valid = 1'b0;
    candidate_fail  = 1'b0;
    if (state == SlotRun) begin
      candidate_valid = lowest[BitSearchIndexWidth] &&
          outstanding < OutstandingWidth'(ReadsInFlightMax) && !kill_hit;
    end else if (state == SlotFail) begin
      candidate_valid = !fail_offered && !kill_hit;
      candidate_fail  = 1'b1;
    end
  end

  assign candidate_member = pick;
  assign candidate_die = member_die[pick];
  assign candidate_page_addr = member_page_addr[pick];
  assign candidate_attempt = member_attempt[pick];

  // owner's transfers on the accumulate port, accepted or not
  assign inflow_beat = port_valid && port_here && port_tag == owner_tag && port_gen == owner_gen;

  always_ff @(posedge clk) begin
    if (!rst_n || grant) begin
      inflow_open <= 1'b0;
    end else begin
      inflow_open <= (inflow_open || inflow_beat) && !(port_valid && port_last);
    end
  end

  // A release waits while a word of the owner still moves into the slot. A
  // first beat counts in its own cycle, because the output unit gives no
  // notice of a transfer it has started, so in Release the busy outputs
  // follow the port within the cycle.
  assign moving = filling || inflow_open || inflow_beat;

  // slot state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= SlotFree;
    end else begin
      unique case (state)
        SlotFree: begin
          if (grant) state <= SlotEntry;
        end
        SlotEntry: begin
          if (kill_hit) state <= SlotRelease;
          else if (entry_mismatch) state <= SlotFail;
          else state <= SlotRun;
        end
        SlotRun: begin
          if (kill_hit) state <= SlotDrain;
          else if (stop_mismatch || outcome_fail) state <= SlotFail;
          else if (complete) state <= SlotOffer;
        end
        SlotFail: begin
          if (kill_hit) state <= SlotDrain;
          else if (fail_taken) state <= SlotRelease;
        end
        SlotOffer: begin
          if (kill_hit) state <= SlotRelease;
          else if (header_taken) state <= SlotStream;
        end
        SlotStream: begin
          if (stream_done) state <= SlotRelease;
        end
        // A transfer that the output unit started in the cycle before the
        // kill sends its first beat two cycles after it, so the slot is held
        // one cycle before Release looks at the port.
        SlotDrain: begin
          state <= SlotRelease;
        end
        SlotRelease: begin
          if (grant) state <= SlotEntry;
          else if (!moving) state <= SlotFree;
        end
        default: state <= SlotFree;
      endcase
    end
  end

  assign mismatch = !kill_hit &&
      ((state == SlotEntry && entry_mismatch) || (state == SlotRun && stop_mismatch));

  always_ff @(posedge clk) begin
    if (grant) begin
      owner_tag <= grant_tag;
      owner_gen <= grant_gen;
      request_die <= grant_die;
      request_page_addr <= grant_page_addr;
      request_page_type <= grant_page_type;
      stripe <= grant_stripe;
    end
  end

  always_ff @(posedge clk) begin
    if (state == SlotEntry) begin
      members <= entry_count;
      block_mask <= entry_mask;
      attempt_last <= entry_retries < entry_entries ? entry_retries : entry_entries;
    end
  end

  // walk, counts and the failure request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_next   <= '0;
      lost_count   <= '0;
      outstanding  <= '0;
      accumulated  <= '0;
      fail_offered <= 1'b0;
    end else if (grant) begin
      fetch_next   <= '0;
      lost_count   <= '0;
      outstanding  <= '0;
      accumulated  <= '0;
      fail_offered <= 1'b0;
    end else begin
      if (fetch_grant) begin
        fetch_next <= fetch_next + 1'b1;
      end
      if (fetch_result && fetch_lost && lost_count != '1) begin
        lost_count <= lost_count + 1'b1;
      end
      outstanding <= outstanding + OutstandingWidth'(candidate_load && !candidate_fail) -
          OutstandingWidth'(outcome_retry) - OutstandingWidth'(done_hit);
      if (done_hit) begin
        accumulated <= accumulated + 1'b1;
      end
      if (candidate_load && candidate_fail) begin
        fail_offered <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_grant) begin
      fetch_member <= member_t'(fetch_next);
    end
  end

  // member table
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int m = 0; m < MembersMax; m++) begin
        member_state[m]   <= MemberEmpty;
        member_attempt[m] <= '0;
      end
    end else if (grant) begin
      for (int m = 0; m < MembersMax; m++) begin
        member_state[m]   <= MemberEmpty;
        member_attempt[m] <= '0;
      end
    end else begin
      for (int m = 0; m < MembersMax; m++) begin
        if (fetch_result && fetch_member == member_t'(m)) begin
          member_state[m] <= fetch_lost ? MemberLost : MemberPending;
        end else if (candidate_load && !candidate_fail && pick == member_t'(m)) begin
          member_state[m] <= MemberIssued;
        end else if (outcome_retry && outcome_member == member_t'(m)) begin
          member_state[m]   <= MemberRetry;
          member_attempt[m] <= member_attempt[m] + 1'b1;
        end else if (done_hit && done_member == member_t'(m)) begin
          member_state[m] <= MemberAccumulated;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int m = 0; m < MembersMax; m++) begin
      if (fetch_result && fetch_member == member_t'(m)) begin
        member_die[m] <= fetch_die;
        member_page_addr[m] <= (fetch_block & ~block_mask) | (request_page_addr & block_mask);
      end
    end
  end

  assign lookup_die = member_die[lookup_member];
  assign lookup_page_addr = member_page_addr[lookup_member];

  assign owned = state != SlotFree && (state != SlotRelease || moving);
  assign running = state == SlotRun;
  assign offer = state == SlotOffer;
  assign even = !accumulated[0];

endmodule

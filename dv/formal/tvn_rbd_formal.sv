module tvn_rbd_formal
  import tvn_pkg::*;
#(
    parameter int unsigned Z = 8
) (
    input logic clk,
    input logic rst_n,

    input logic reserve_valid,
    input tag_t reserve_tag,
    input gen_t reserve_gen,
    input logic [DieWidth-1:0] reserve_die,
    input logic [PageAddrWidth-1:0] reserve_page_addr,
    input logic [PageTypeWidth-1:0] reserve_page_type,
    input stripe_t reserve_stripe_index,

    input logic req_ready,
    input logic outcome_valid,
    input tag_t outcome_tag,
    input gen_t outcome_gen,
    input rebuild_slot_t outcome_slot,
    input member_t outcome_member,
    input logic outcome_erased,
    input rebuild_slot_t lookup_slot,
    input member_t lookup_member,

    input logic accumulate_valid,
    input tag_t accumulate_tag,
    input gen_t accumulate_gen,
    input rebuild_slot_t accumulate_slot,
    input member_t accumulate_member,
    input logic [StreamWidth-1:0] accumulate_data,
    input logic accumulate_last,

    input logic header_ready,
    input logic data_ready,

    input logic member_read,
    input logic member_write,
    input logic [StripeWidth+MemberWidth-1:0] member_addr,
    input logic count_write,
    input stripe_t count_index,
    input logic page_bits_write,
    input logic [ApbDataWidth-1:0] wdata,

    input logic accept_valid,
    input tag_t accept_tag,
    input stripe_t accept_stripe_index,

    input logic kill_valid,
    input tag_t kill_tag,
    input gen_t kill_gen,

    input config_t cfg
);

  localparam int unsigned Beats = tvn_code_pkg::InfoCols * Z / StreamWidth;
  localparam int unsigned BeatWidth = $clog2(Beats);
  localparam int unsigned Slots = RebuildSlotCount;

  // codes of the slot states of tvn_rbd_slot, whose enum Yosys cannot reach through the hierarchy
  localparam logic [2:0] SlotFree = 3'd0;
  localparam logic [2:0] SlotRun = 3'd2;
  localparam logic [2:0] SlotFail = 3'd3;
  localparam logic [2:0] SlotDrain = 3'd6;
  localparam logic [2:0] SlotRelease = 3'd7;

  tvn_rbd_reserve_if reserve ();
  tvn_peer_if peer ();
  tvn_accumulate_if accumulate ();
  tvn_source_if #(.Z(Z)) rebuilt ();
  tvn_rbd_regs_if regs ();
  tvn_accept_if accept ();
  tvn_kill_if kill ();
  tvn_config_if config_bus ();
  tvn_event_if event_bus ();

  assign reserve.valid = reserve_valid;
  assign reserve.tag = reserve_tag;
  assign reserve.gen = reserve_gen;
  assign reserve.die = reserve_die;
  assign reserve.page_addr = reserve_page_addr;
  assign reserve.page_type = reserve_page_type;
  assign reserve.stripe_index = reserve_stripe_index;
  assign peer.req_ready = req_ready;
  assign peer.outcome_valid = outcome_valid;
  assign peer.outcome_tag = outcome_tag;
  assign peer.outcome_gen = outcome_gen;
  assign peer.outcome_slot = outcome_slot;
  assign peer.outcome_member = outcome_member;
  assign peer.outcome_erased = outcome_erased;
  assign peer.lookup_slot = lookup_slot;
  assign peer.lookup_member = lookup_member;
  assign accumulate.valid = accumulate_valid;
  assign accumulate.tag = accumulate_tag;
  assign accumulate.gen = accumulate_gen;
  assign accumulate.slot = accumulate_slot;
  assign accumulate.member = accumulate_member;
  assign accumulate.data = accumulate_data;
  assign accumulate.last = accumulate_last;
  assign rebuilt.header_ready = header_ready;
  assign rebuilt.data_ready = data_ready;
  assign regs.member_read = member_read;
  assign regs.member_write = member_write;
  assign regs.member_addr = member_addr;
  assign regs.count_write = count_write;
  assign regs.count_index = count_index;
  assign regs.page_bits_write = page_bits_write;
  assign regs.wdata = wdata;
  assign accept.valid = accept_valid;
  assign accept.tag = accept_tag;
  assign accept.stripe_index = accept_stripe_index;
  assign kill.valid = kill_valid;
  assign kill.tag = kill_tag;
  assign kill.gen = kill_gen;
  assign config_bus.cfg = cfg;
  assign config_bus.idle = 1'b0;
  assign config_bus.busy_count = '0;

  tvn_rbd #(
      .Z(Z)
  ) u_rbd (
      .clk(clk),
      .rst_n(rst_n),
      .reserve(reserve),
      .peer(peer),
      .accumulate(accumulate),
      .rebuilt(rebuilt),
      .regs(regs),
      .accept(accept),
      .kill(kill),
      .config_bus(config_bus),
      .events(event_bus)
  );

  logic started = 1'b1;

  // Only the solver sees the initial value of started. It forces a reset in
  // the first cycle, and rst_n stays free after that to reset mid-rebuild.
  always_ff @(posedge clk) started <= 1'b0;

  always_comb begin
    if (started) assume (!rst_n);
  end

  // accumulate transfers end on their last beat, as the output unit sends them
  logic [BeatWidth-1:0] port_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_beat <= '0;
    end else if (accumulate_valid) begin
      port_beat <= accumulate_last ? '0 : port_beat + 1'b1;
    end
  end

  always_comb begin
    if (rst_n && accumulate_valid) begin
      assume (accumulate_last == (port_beat == BeatWidth'(Beats - 1)));
    end
  end

  // views of the unit
  logic [Slots-1:0] owned;
  logic [Slots-1:0] grant;
  logic [Slots-1:0] filling;
  logic [Slots-1:0] accepting;
  logic [Slots-1:0] write_here;
  logic [Slots-1:0][2:0] state;
  tag_t [Slots-1:0] owner_tag;
  gen_t [Slots-1:0] owner_gen;
  logic [Slots-1:0] kill_hit;
  logic [Slots-1:0] inflow_open;

  assign owned = u_rbd.owned;
  assign grant = u_rbd.grant;
  assign filling = u_rbd.filling;
  assign accepting = u_rbd.accepting;
  assign write_here = {u_rbd.u_accum.g_slot[1].write_here, u_rbd.u_accum.g_slot[0].write_here};
  assign state = {u_rbd.g_slot[1].u_slot.state, u_rbd.g_slot[0].u_slot.state};
  assign owner_tag = {u_rbd.owner_tag[1], u_rbd.owner_tag[0]};
  assign owner_gen = {u_rbd.owner_gen[1], u_rbd.owner_gen[0]};
  assign kill_hit = u_rbd.kill_hit;
  assign inflow_open = {u_rbd.g_slot[1].u_slot.inflow_open, u_rbd.g_slot[0].u_slot.inflow_open};

  // A tag starts again only once it is not busy, so no request reserves a
  // slot while its tag holds the other.
  always_comb begin
    if (rst_n && reserve_valid) begin
      for (int s = 0; s < Slots; s++) begin
        assume (!(owned[s] && owner_tag[s] == reserve_tag));
      end
    end
  end

  // grants and releases counted apart from the slot state
  logic [Slots-1:0] owned_before;
  logic [Slots-1:0] filling_before;
  logic [Slots-1:0] accepting_before;
  logic [Slots-1:0][1:0] grants_seen;
  logic [Slots-1:0][1:0] releases_seen;
  logic [Slots-1:0] releasing;
  logic [Slots-1:0][1:0] grants_open;
  tag_t [Slots-1:0] tag_before;
  gen_t [Slots-1:0] gen_before;
  logic [Slots-1:0] owner_beat;
  logic [Slots-1:0] port_open;
  logic [Slots-1:0] killed_before;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned_before <= '0;
      filling_before <= '0;
      accepting_before <= '0;
      grants_seen <= '0;
      releases_seen <= '0;
      port_open <= '0;
      killed_before <= '0;
    end else begin
      owned_before <= owned;
      filling_before <= filling;
      accepting_before <= accepting;
      for (int s = 0; s < Slots; s++) begin
        grants_seen[s] <= grants_seen[s] + 2'(grant[s]);
        releases_seen[s] <= releases_seen[s] + 2'(releasing[s]);
        port_open[s] <= (port_open[s] || (owned[s] && owner_beat[s])) &&
            !(accumulate_valid && accumulate_last);
        killed_before[s] <= kill_hit[s] && (state[s] == SlotRun || state[s] == SlotFail);
      end
    end
    tag_before <= owner_tag;
    gen_before <= owner_gen;
  end

  for (genvar s = 0; s < Slots; s++) begin : g_count
    assign releasing[s] = owned_before[s] && !owned[s];
    assign grants_open[s] = grants_seen[s] - releases_seen[s] - 2'(releasing[s]);
    assign owner_beat[s] = accumulate_valid && accumulate_slot == rebuild_slot_t'(s) &&
        accumulate_tag == owner_tag[s] && accumulate_gen == owner_gen[s];
  end

  // ownership and release
  logic in_reset;

  always_ff @(posedge clk) in_reset <= !rst_n;

  for (genvar s = 0; s < Slots; s++) begin : g_slot
    always_comb begin
      if (rst_n && !in_reset) begin
        grant_of_free_slot : assert (!grant[s] || !owned[s]);
        one_owner :
        assert (!(owned_before[s] && owned[s]) ||
            (owner_tag[s] == tag_before[s] && owner_gen[s] == gen_before[s]));
        released_once_per_grant : assert (grants_open[s] == 2'(owned[s]));
        free_not_owned : assert (state[s] != SlotFree || !owned[s]);
        owned_until_release : assert (state[s] == SlotFree || state[s] == SlotRelease || owned[s]);
        released_in_release_state : assert (!releasing[s] || state[s] == SlotRelease);
        release_after_transfer : assert (!releasing[s] || (!filling[s] && !accepting_before[s]));
        write_into_owned_slot : assert (!write_here[s] || (owned[s] && filling[s]));
        busy_while_owned : assert (!owned[s] || kill.busy[owner_tag[s]]);
        filling_while_collecting :
        assert (!filling[s] || state[s] == SlotRun || state[s] == SlotFail ||
            state[s] == SlotDrain || state[s] == SlotRelease);

        // A transfer of the owner that began while the slot was held, or
        // whose first beat comes in the release cycle, keeps the slot.
        held_through_transfer : assert (!port_open[s] || owned[s]);
        held_beside_first_beat : assert (!(owned_before[s] && owner_beat[s]) || owned[s]);

        // a transfer started before a kill has its first beat up to two cycles later
        held_after_kill : assert (!killed_before[s] || (owned[s] && state[s] == SlotDrain));
        inflow_tracked : assert (!owned[s] || inflow_open[s] == port_open[s]);
      end
    end
  end

  always_comb begin
    if (rst_n && !in_reset) begin
      busy_only_owned :
      assert (kill.busy == ((owned[0] ? TagCount'(1) << owner_tag[0] : '0) |
          (owned[1] ? TagCount'(1) << owner_tag[1] : '0)));
    end
  end

  // Of the peer request rules only the withdrawal at a kill is proved. That a
  // request belongs to an owned slot is checked in simulation only, because the
  // free accumulate port can complete a rebuild whose last peer request is
  // still on offer.
  logic request_killed_before;
  tag_t request_tag_before;
  gen_t request_gen_before;

  always_ff @(posedge clk) begin
    request_killed_before <= rst_n && peer.req_valid && kill_valid && kill_tag == peer.req_tag &&
        kill_gen == peer.req_gen;
    request_tag_before <= peer.req_tag;
    request_gen_before <= peer.req_gen;
  end

  always_comb begin
    if (rst_n && !in_reset) begin
      request_dropped_at_kill :
      assert (!request_killed_before || !peer.req_valid || peer.req_tag != request_tag_before ||
          peer.req_gen != request_gen_before);
    end
  end

  // Invariants of the accumulate pipeline, which the induction needs because
  // the properties alone also hold in unreachable states that lead to a
  // failure. Each is asserted, so none narrows the proof.
  logic taking;
  rebuild_slot_t take_slot;
  logic write_valid;
  rebuild_slot_t write_slot;
  logic write_last;
  logic [BeatWidth-1:0] in_beat;

  assign taking = u_rbd.u_accum.taking;
  assign take_slot = u_rbd.u_accum.take_slot;
  assign write_valid = u_rbd.u_accum.write_valid;
  assign write_slot = u_rbd.u_accum.write_slot;
  assign write_last = u_rbd.u_accum.write_last;
  assign in_beat = u_rbd.u_accum.in_beat;

  always_comb begin
    if (rst_n && !in_reset) begin
      taking_fills : assert (!taking || filling[take_slot]);
      writing_fills : assert (!write_valid || filling[write_slot]);
      filling_while_moving :
      assert ((filling[0] == ((taking && take_slot == 1'b0) ||
          (write_valid && write_slot == 1'b0))) && (filling[1] == ((taking && take_slot == 1'b1) ||
          (write_valid && write_slot == 1'b1))));
      last_write_alone : assert (!(write_valid && write_last) || !taking);
      middle_write_continues :
      assert (!write_valid || write_last || (taking && take_slot == write_slot));
      taking_past_first_beat : assert (!taking || in_beat != '0);
      in_beat_behind_port :
      assert (u_rbd.u_accum.in_valid ? (u_rbd.u_accum.in_last ?
          port_beat == '0 : port_beat == in_beat + 1'b1) : port_beat == in_beat);
      in_last_on_final_beat :
      assert (!u_rbd.u_accum.in_valid ||
          u_rbd.u_accum.in_last == (in_beat == BeatWidth'(Beats - 1)));
    end
  end

  // The proof is not vacuous: a slot is released after a kill in a transfer,
  // after a failed rebuild, and after a failure whose release waited for a
  // transfer of its owner. Slot 1 takes the same paths.
  logic [2:0] state_before;
  logic failed_since_grant;

  always_ff @(posedge clk) state_before <= state[0];

  always_ff @(posedge clk) begin
    if (!rst_n || grant[0]) begin
      failed_since_grant <= 1'b0;
    end else if (state[0] == SlotFail) begin
      failed_since_grant <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n && !in_reset) begin
      released_after_drain : cover (releasing[0] && state_before == SlotDrain);
      released_after_failure : cover (releasing[0] && state_before == SlotFail);
      released_after_failure_transfer :
      cover (releasing[0] && state_before == SlotRelease && failed_since_grant);
    end
  end

endmodule

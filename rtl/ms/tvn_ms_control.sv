module tvn_ms_control
  import tvn_pkg::*;
  import tvn_ms_schedule_pkg::*;
  import tvn_ms_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // loads, seen at the handshake
    input logic load_fire,
    input logic load_slot,
    input logic load_last,
    output logic [1:0] load_open,

    tvn_ms_ctrl_if.core ctrl,
    tvn_kill_if.unit kill,

    // block entering R0, and the same block a cycle ahead
    output block_t issue_next,
    output block_t issue,

    // block leaving phase two, only its layer fields matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input block_t decide,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic block_stable,
    input logic [1:0] layer_satisfied,
    output logic [1:0] halt_write_next,
    output logic [1:0] halt_write,

    // readout per slot
    output logic [1:0] readout_start,
    output source_header_t readout_header[2],
    output logic [1:0] readout_withdraw,
    input logic [1:0] readout_busy
);

  localparam int unsigned DrainWidth = $clog2(WriteLag + 3);
  localparam logic [DrainWidth-1:0] DrainCycles = DrainWidth'(WriteLag + 2);
  localparam logic [ScheduleIndexWidth-1:0] LastIndex = ScheduleIndexWidth'(ScheduleLength - 1);
  localparam logic [IterWidth-1:0] IterCapValue = IterWidth'(IterCap);

  slot_state_e state[2];
  tag_t tag_q[2];
  gen_t gen_q[2];
  logic [31:0] seed_q[2];
  peer_mark_t peer_q[2];
  logic [IterWidth-1:0] limit_q[2];
  logic [IterWidth-1:0] iter_issued[2];
  logic [IterWidth-1:0] iter_done[2];
  logic [RunWidth-1:0] run_count[2];
  logic [1:0] halt;
  logic [1:0] reads_done;
  logic [1:0] result_pending;
  logic [1:0] result_success;
  logic [IterWidth-1:0] result_iterations[2];
  logic [1:0] offer_pending;
  logic [DrainWidth-1:0] drain[2];
  logic [1:0] kill_hit;
  logic [1:0] kill_load;
  logic start_fire;
  logic kill_start;
  logic [1:0] can_run;
  logic [1:0] decided;
  logic [1:0] drained;

  logic running;
  logic current;
  logic [ScheduleIndexWidth-1:0] index;
  logic [ScheduleIndexWidth-1:0] index_next;
  logic [1:0] q_bank;
  logic layer_parity;
  logic issuing;
  schedule_entry_t entry;
  logic [IterWidth-1:0] entry_iteration;
  logic boundary;
  logic pick_valid;
  logic pick;
  logic layer_stable;
  logic layer_stable_next;
  logic result_slot_pick;
  logic result_load;

  // kill matches
  assign start_fire = ctrl.start_valid && ctrl.start_ready;
  assign kill_start = kill.valid && kill.tag == ctrl.start_tag && kill.gen == ctrl.start_gen;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      kill_hit[s] = kill.valid && kill.tag == tag_q[s] && kill.gen == gen_q[s] &&
          (state[s] == SlotDecoding || state[s] == SlotFinishing);
      kill_load[s] = kill.valid && kill.tag == tag_q[s] && kill.gen == gen_q[s] &&
          state[s] == SlotLoading;
    end
  end

  // A slot starts an iteration only back to back with its last one or once its
  // writes have drained, because the ROM was checked for those two cases only.
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      can_run[s] = state[s] == SlotDecoding && !halt[s] && !reads_done[s] && !kill_hit[s] &&
          (drain[s] == '0 || (running && current == s[0]));
    end
  end

  // The ROM is read through two kept copies of the index, one for the block's place in
  // the layer and its column and one for its shift and edge address, so that no index
  // flop decodes the whole ROM.
  schedule_entry_t lookup[2];

  for (genvar k = 0; k < 2; k++) begin : g_lookup
    logic [ScheduleIndexWidth-1:0] lookup_index;

    tvn_keep_copy #(
        .Width(ScheduleIndexWidth),
        .Reset(1'b1)
    ) u_lookup_index (
        .clk(clk),
        .rst_n(rst_n),
        .en(1'b1),
        .d(index_next),
        .q(lookup_index)
    );

    assign lookup[k] = Schedule[lookup_index];
  end

  always_comb begin
    entry = lookup[0];
    entry.shift = lookup[1].shift;
    entry.edge_addr = lookup[1].edge_addr;
  end

  assign issuing = running && !halt[current] && !kill_hit[current];
  assign entry_iteration = index == '0 ? iter_issued[current] + 1'b1 : iter_issued[current];
  assign boundary = issuing && index == LastIndex;

  // slot H goes first, and it takes over from slot S at an iteration boundary
  always_comb begin
    pick_valid = 1'b0;
    pick = 1'b0;
    if (can_run[0] && !(running && current == 1'b0 && boundary &&
                        entry_iteration == limit_q[0])) begin
      pick_valid = 1'b1;
      pick = 1'b0;
    end else if (can_run[1] && !(running && current == 1'b1 && boundary &&
                                 entry_iteration == limit_q[1])) begin
      pick_valid = 1'b1;
      pick = 1'b1;
    end
  end

  // the index starts again at every iteration and whenever the core stops issuing
  assign index_next = issuing && !boundary ? index + 1'b1 : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      current <= 1'b0;
      index <= '0;
      q_bank <= '0;
      layer_parity <= 1'b0;
    end else begin
      index <= index_next;
      if (issuing && entry.valid && entry.first) begin
        q_bank <= q_bank == 2'd2 ? 2'd0 : q_bank + 1'b1;
        layer_parity <= !layer_parity;
      end
      if (!issuing || boundary) begin
        running <= pick_valid;
        current <= pick;
      end
    end
  end

  always_comb begin
    issue_next = '0;
    if (issuing) begin
      issue_next.valid = entry.valid;
      issue_next.slot = current;
      issue_next.fresh = entry_iteration == IterWidth'(1);
      issue_next.first = entry.first;
      issue_next.last = entry.last;
      issue_next.q_bank = entry.first ? (q_bank == 2'd2 ? 2'd0 : q_bank + 1'b1) : q_bank;
      issue_next.parity = entry.first ? !layer_parity : layer_parity;
      issue_next.row = entry.row;
      issue_next.col = entry.col;
      issue_next.position = entry.position;
      issue_next.shift = entry.shift;
      issue_next.edge_addr = entry.edge_addr;
    end
  end

  always_ff @(posedge clk) begin
    issue <= issue_next;
    if (!rst_n) begin
      issue.valid <= 1'b0;
    end
  end

  // stop rule
  assign layer_stable_next = (decide.first ? 1'b1 : layer_stable) && block_stable;

  always_ff @(posedge clk) begin
    if (decide.valid) begin
      layer_stable <= layer_stable_next;
    end
  end

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      decided[s] = decide.valid && decide.last && decide.slot == s[0] && !halt[s] &&
          state[s] == SlotDecoding;
    end
  end

  // a load that ends clears the halt of its slot in the same cycle
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      halt_write_next[s] = halt[s];
      if (load_fire && load_slot == s[0] && load_last && state[s] != SlotDiscarding &&
          !kill_load[s]) begin
        halt_write_next[s] = 1'b0;
      end
    end
  end

  // slots
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < 2; s++) begin
        state[s] <= SlotFree;
        drain[s] <= '0;
        limit_q[s] <= IterWidth'(1);
        iter_issued[s] <= '0;
        iter_done[s] <= '0;
        run_count[s] <= '0;
      end
      halt <= '0;
      halt_write <= '0;
      reads_done <= '0;
      result_pending <= '0;
      offer_pending <= '0;
    end else begin
      halt_write <= halt_write_next;
      for (int s = 0; s < 2; s++) begin
        // start, the load follows
        if (start_fire && ctrl.start_slot == s[0]) begin
          state[s]  <= kill_start ? SlotDiscarding : SlotLoading;
          tag_q[s]  <= ctrl.start_tag;
          gen_q[s]  <= ctrl.start_gen;
          seed_q[s] <= ctrl.start_seed;
          peer_q[s] <= ctrl.start_peer;
          if (ctrl.start_limit == '0) begin
            limit_q[s] <= IterWidth'(1);
          end else if (ctrl.start_limit > IterCapValue) begin
            limit_q[s] <= IterCapValue;
          end else begin
            limit_q[s] <= ctrl.start_limit;
          end
          iter_issued[s] <= '0;
          iter_done[s]   <= '0;
          run_count[s]   <= '0;
        end

        // A killed job still takes its remaining columns, because the mapper
        // keeps sending them. The slot frees at the last one.
        if (kill_load[s]) begin
          state[s] <= SlotDiscarding;
        end
        if (load_fire && load_slot == s[0] && load_last) begin
          if (state[s] == SlotDiscarding || kill_load[s]) begin
            state[s] <= SlotFree;
          end else begin
            state[s] <= SlotDecoding;
            halt[s] <= 1'b0;
            reads_done[s] <= 1'b0;
          end
        end

        // reads issued
        if (issuing && current == s[0]) begin
          drain[s] <= DrainCycles;
          if (index == '0) begin
            iter_issued[s] <= entry_iteration;
          end
          if (boundary && entry_iteration == limit_q[s]) begin
            reads_done[s] <= 1'b1;
          end
        end else if (drain[s] != '0) begin
          drain[s] <= drain[s] - 1'b1;
        end

        // layer decisions
        if (decided[s] && !kill_hit[s]) begin
          if (layer_stable_next && layer_satisfied[decide.parity]) begin
            run_count[s] <= run_count[s] + 1'b1;
          end else begin
            run_count[s] <= '0;
          end
          if (decide.row == RowWidth'(Rows - 1)) begin
            iter_done[s] <= iter_done[s] + 1'b1;
          end
          if (layer_stable_next && layer_satisfied[decide.parity] &&
              run_count[s] == RunWidth'(Rows - 1)) begin
            halt[s] <= 1'b1;
            state[s] <= SlotFinishing;
            result_pending[s] <= 1'b1;
            result_success[s] <= 1'b1;
            result_iterations[s] <= iter_done[s] + 1'b1;
            offer_pending[s] <= 1'b1;
          end else if (decide.row == RowWidth'(Rows - 1) && iter_done[s] + 1'b1 == limit_q[s]) begin
            halt[s] <= 1'b1;
            state[s] <= SlotFinishing;
            result_pending[s] <= 1'b1;
            result_success[s] <= 1'b0;
            result_iterations[s] <= limit_q[s];
          end
        end

        // kill drops the job and anything not yet presented
        if (kill_hit[s]) begin
          halt[s] <= 1'b1;
          state[s] <= SlotFinishing;
          result_pending[s] <= 1'b0;
          offer_pending[s] <= 1'b0;
        end

        // readout and result hand-off
        if (readout_start[s]) begin
          offer_pending[s] <= 1'b0;
        end
        if (result_load && result_slot_pick == s[0]) begin
          result_pending[s] <= 1'b0;
        end

        if (state[s] == SlotFinishing && !result_pending[s] && !offer_pending[s] &&
            !readout_busy[s] && drain[s] == '0 && !(running && current == s[0]) &&
            !(ctrl.result_valid && ctrl.result_slot == s[0]) && !kill_hit[s]) begin
          state[s] <= SlotFree;
        end
      end
    end
  end

  // readout starts once no block of the slot is in flight
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      drained[s] = drain[s] == '0 && !(running && current == s[0]);
      readout_start[s] = offer_pending[s] && drained[s] && !kill_hit[s] && !readout_busy[s];
      readout_withdraw[s] = kill_hit[s];
      readout_header[s].tag = tag_q[s];
      readout_header[s].gen = gen_q[s];
      readout_header[s].soft_job = s[0];
      readout_header[s].plain = 1'b0;
      readout_header[s].seed = seed_q[s];
      readout_header[s].iterations = result_iterations[s];
      readout_header[s].peer = peer_q[s];
    end
  end

  // result, slot H first
  assign result_slot_pick = !result_pending[0] || kill_hit[0];
  assign result_load = (!ctrl.result_valid || ctrl.result_ready) &&
      ((result_pending[0] && !kill_hit[0]) || (result_pending[1] && !kill_hit[1]));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl.result_valid <= 1'b0;
    end else if (result_load) begin
      ctrl.result_valid <= 1'b1;
      ctrl.result_slot <= result_slot_pick;
      ctrl.result_tag <= tag_q[result_slot_pick];
      ctrl.result_gen <= gen_q[result_slot_pick];
      ctrl.result_success <= result_success[result_slot_pick];
      ctrl.result_iterations <= result_iterations[result_slot_pick];
      ctrl.result_peer <= peer_q[result_slot_pick];
    end else if (ctrl.result_ready) begin
      ctrl.result_valid <= 1'b0;
    end
  end

  // job status
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      ctrl.slot_free[s] = state[s] == SlotFree;
      load_open[s] = state[s] == SlotLoading || state[s] == SlotDiscarding;
    end
    ctrl.start_ready = rst_n && state[ctrl.start_slot] == SlotFree;
    kill.busy = '0;
    for (int s = 0; s < 2; s++) begin
      if (state[s] != SlotFree) begin
        kill.busy[tag_q[s]] = 1'b1;
      end
    end
    if (ctrl.result_valid) begin
      kill.busy[ctrl.result_tag] = 1'b1;
    end
  end

endmodule

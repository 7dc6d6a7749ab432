module tvn_ms_checker
  import tvn_pkg::*;
  import tvn_ms_schedule_pkg::*;
  import tvn_ms_pkg::*;
#(
    parameter int unsigned Z = 512
) (
    input logic clk,
    input logic rst_n,

    // start
    input logic [1:0] slot_free,
    input logic start_valid,
    input logic start_ready,
    input logic start_slot,
    input tag_t start_tag,
    input gen_t start_gen,
    input peer_mark_t start_peer,

    // result
    input logic result_valid,
    input logic result_ready,
    input logic result_slot,
    input tag_t result_tag,
    input gen_t result_gen,
    input logic result_success,
    input logic [IterWidth-1:0] result_iterations,
    input peer_mark_t result_peer,

    // kill
    input logic kill_valid,
    input tag_t kill_tag,
    input gen_t kill_gen,
    input logic [TagCount-1:0] kill_busy,

    // sources, slot H then slot S
    input logic [1:0] header_valid,
    input logic [1:0] header_ready,
    input source_header_t [1:0] header,
    input logic [1:0] data_valid,
    input logic [1:0] data_ready,
    input logic [1:0][Z-1:0] data,
    input logic [1:0] data_last,

    // memory traffic
    input block_t issue,
    input block_t q_write_block,
    input block_t q_read_block,
    input block_t write_block,
    input logic [1:0] halt_write,
    input logic load_fire,
    input logic load_slot,
    input logic load_last,
    input logic [1:0] out_en,

    // slot control
    input slot_state_e state[2],
    input tag_t owner_tag[2],
    input gen_t owner_gen[2],
    input logic result_load,
    input logic result_slot_pick,

    // iteration counters
    input logic [IterWidth-1:0] limit[2],
    input logic [IterWidth-1:0] iter_issued[2],
    input logic [IterWidth-1:0] iter_done[2]
);

  logic [1:0] kill_names_header;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      kill_names_header[s] = kill_valid && kill_tag == header[s].tag && kill_gen == header[s].gen;
    end
  end

  // start protocol
  start_to_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid && start_ready |->
      slot_free[start_slot]);

  start_held :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid && !start_ready |=>
      start_valid && $stable(
      {start_slot, start_tag, start_gen}
  ));

  load_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) load_fire |->
      state[load_slot] == SlotLoading || state[load_slot] == SlotDiscarding);

  // a job killed after its start was taken never gives a result
  logic [1:0] dropped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dropped <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        if (start_valid && start_ready && start_slot == s[0]) begin
          dropped[s] <= kill_valid && kill_tag == start_tag && kill_gen == start_gen;
        end else if (kill_valid && kill_tag == owner_tag[s] && kill_gen == owner_gen[s] &&
                     state[s] != SlotFree) begin
          dropped[s] <= 1'b1;
        end
      end
    end
  end

  // peer mark kept from the start
  peer_mark_t started_peer[2];

  always_ff @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      if (start_valid && start_ready && start_slot == s[0]) begin
        started_peer[s] <= start_peer;
      end
    end
  end

  soft_start_without_peer :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid && start_slot |->
      !start_peer.valid);

  result_peer_from_start :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |->
      result_peer == started_peer[result_slot]);

  no_result_after_kill :
  assert property (@(posedge clk) disable iff (!rst_n) result_load |->
      !dropped[result_slot_pick] && state[result_slot_pick] == SlotFinishing);

  for (genvar s = 0; s < 2; s++) begin : g_load_slot
    discard_frees_at_last :
    assert property (@(posedge clk) disable iff (!rst_n)
        state[s] == SlotDiscarding && load_fire && load_slot == s && load_last |=>
        state[s] == SlotFree);

    dropped_never_decodes :
    assert property (@(posedge clk) disable iff (!rst_n) dropped[s] && state[s] != SlotFinishing
        |-> state[s] != SlotDecoding);

    busy_while_owned :
    assert property (@(posedge clk) disable iff (!rst_n) state[s] != SlotFree |->
        kill_busy[owner_tag[s]]);
  end

  // result handshake
  result_held :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid && !result_ready |=>
      result_valid && $stable(
      {result_slot, result_tag, result_gen, result_success, result_iterations, result_peer}
  ));

  result_iterations_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |->
      result_iterations >= IterWidth'(1) && result_iterations <= IterWidth'(IterCap));

  for (genvar s = 0; s < 2; s++) begin : g_slot
    // iteration limits
    limit_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        limit[s] >= IterWidth'(1) && limit[s] <= IterWidth'(IterCap) ||
        iter_issued[s] == '0);

    issued_within_limit :
    assert property (@(posedge clk) disable iff (!rst_n) iter_issued[s] <= limit[s] ||
        iter_issued[s] == '0);

    done_within_limit :
    assert property (@(posedge clk) disable iff (!rst_n) iter_done[s] <= limit[s] ||
        iter_done[s] == '0);

    // source handshakes, withdrawn only by a kill of the same job
    header_held :
    assert property (@(posedge clk) disable iff (!rst_n) header_valid[s] && !header_ready[s] |=>
        (header_valid[s] && $stable(
        header[s]
    )) || $past(
        kill_names_header[s]
    ));

    data_held :
    assert property (@(posedge clk) disable iff (!rst_n) data_valid[s] && !data_ready[s] |=>
        (data_valid[s] && $stable(
        {data[s], data_last[s]}
    )) || $past(
        kill_names_header[s]
    ));

    header_peer_from_start :
    assert property (@(posedge clk) disable iff (!rst_n) header_valid[s] |->
        !header[s].plain && header[s].peer == started_peer[s]);

    header_before_data :
    assert property (@(posedge clk) disable iff (!rst_n) !(header_valid[s] && data_valid[s]));

    // one access a cycle on every APP bank
    decode_banks_differ :
    assert property (@(posedge clk) disable iff (!rst_n)
        issue.valid && issue.slot == s && write_block.valid && write_block.slot == s &&
        !halt_write[s] |-> issue.col[0] != write_block.col[0]);

    load_alone :
    assert property (@(posedge clk) disable iff (!rst_n) load_fire && load_slot == s |->
        !(issue.valid && issue.slot == s) && !out_en[s] &&
        !(write_block.valid && write_block.slot == s && !halt_write[s]));

    readout_alone :
    assert property (@(posedge clk) disable iff (!rst_n) out_en[s] |->
        !(issue.valid && issue.slot == s) &&
        !(write_block.valid && write_block.slot == s && !halt_write[s]));
  end

  // a column is read only after every write of it has landed
  logic [2:0] pending[2][Columns];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '{default: '0};
    end else begin
      for (int s = 0; s < 2; s++) begin
        for (int c = 0; c < Columns; c++) begin
          pending[s][c] <= pending[s][c] +
              3'(issue.valid && issue.slot == s[0] && issue.col == ColumnWidth'(c)) -
              3'(write_block.valid && write_block.slot == s[0] &&
                 write_block.col == ColumnWidth'(c));
        end
      end
    end
  end

  read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) issue.valid |->
      pending[issue.slot][issue.col] == '0);

  // every block written back was issued since reset
  write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) write_block.valid |->
      pending[write_block.slot][write_block.col] != '0);

  // The phase-two delay keeps its valid bits apart from the rest of each block, so its
  // output is compared with a copy of the issued blocks delayed in flops.
  block_t delayed[PhaseTwoDelay];

  always_ff @(posedge clk) begin
    delayed[0] <= issue;
    for (int k = 1; k < PhaseTwoDelay; k++) begin
      delayed[k] <= delayed[k-1];
    end
    if (!rst_n) begin
      for (int k = 0; k < PhaseTwoDelay; k++) begin
        delayed[k].valid <= 1'b0;
      end
    end
  end

  phase_two_delay_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      q_read_block.valid == delayed[PhaseTwoDelay-1].valid &&
      (!q_read_block.valid || q_read_block == delayed[PhaseTwoDelay-1]));

  // q buffer banks are single port
  q_banks_differ :
  assert property (@(posedge clk) disable iff (!rst_n) q_write_block.valid && q_read_block.valid |->
      q_write_block.q_bank != q_read_block.q_bank);

endmodule

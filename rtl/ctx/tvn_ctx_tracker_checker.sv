module tvn_ctx_tracker_checker
  import tvn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic alloc_valid,
    input logic alloc_ready,
    input tag_t alloc_tag,
    input gen_t alloc_gen,
    input read_kind_e alloc_kind,
    input tier_e alloc_tier,
    input read_aux_t alloc_aux,
    input read_id_t alloc_id,
    input logic discard_valid,
    input read_id_t discard_id,
    input logic discard_request_valid,
    input tag_t discard_tag,
    input gen_t discard_gen,
    input read_id_t lookup_id,
    input read_entry_t lookup_entry,
    input logic free_valid,
    input read_id_t free_id,
    input logic alloc_live,
    input logic kill_valid,
    input tag_t kill_tag,
    input gen_t kill_gen,
    input logic alloc_take,
    input logic allocated,
    input read_entry_t entries[ReadIdCount]
);

  localparam int unsigned OwnerWidth = $bits(
      tag_t
  ) + $bits(
      gen_t
  ) + $bits(
      read_kind_e
  ) + $bits(
      tier_e
  ) + $bits(
      read_aux_t
  );

  typedef logic [OwnerWidth-1:0] owner_t;

  logic   [ReadIdCount-1:0] entry_valid;
  logic   [ReadIdCount-1:0] entry_discard;
  owner_t [ReadIdCount-1:0] entry_owner;
  logic   [ReadIdCount-1:0] alloc_here;
  logic   [ReadIdCount-1:0] free_here;
  logic   [ReadIdCount-1:0] discard_here;
  logic   [ReadIdCount-1:0] kill_here;

  // Keep per-entry terms in module-level vectors. Verilator 5.052 misreads
  // signals declared inside a generate block when they appear in a |=> property.
  for (genvar r = 0; r < ReadIdCount; r++) begin : g_flat
    assign entry_valid[r] = entries[r].valid;
    assign entry_discard[r] = entries[r].discard;
    assign entry_owner[r] = {
      entries[r].tag, entries[r].gen, entries[r].kind, entries[r].tier, entries[r].aux
    };
    assign alloc_here[r] = alloc_take && alloc_id == read_id_t'(r);
    assign free_here[r] = free_valid && free_id == read_id_t'(r);
    assign discard_here[r] = (discard_valid && discard_id == read_id_t'(r))
        || (discard_request_valid && entries[r].tag == discard_tag
        && entries[r].gen == discard_gen);
    assign kill_here[r] = kill_valid && entries[r].tag == kill_tag && entries[r].gen == kill_gen;
  end

  // allocation handshake
  closed_in_reset :
  assert property (@(posedge clk) !rst_n |-> !alloc_ready);

  ready_while_any_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_ready == (entry_valid != '1));

  take_is_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_take == (alloc_valid && alloc_ready));

  allocated_flag :
  assert property (@(posedge clk) disable iff (!rst_n) allocated == (entry_valid != '0));

  alloc_names_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_take |-> !entries[alloc_id].valid);

  // lookup by the syndrome unit
  lookup_matches :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_entry == entries[lookup_id]);

  // life of every entry
  for (genvar r = 0; r < ReadIdCount; r++) begin : g_entry
    alloc_fills_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        alloc_here[r] |=> entry_valid[r] && entry_discard[r] == !$past(
        alloc_live
    ) && entry_owner[r] == $past(
        {alloc_tag, alloc_gen, alloc_kind, alloc_tier, alloc_aux}
    ));

    free_clears_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        free_here[r] && !alloc_here[r] |=> !entry_valid[r]);

    free_entry_stays_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        !entry_valid[r] && !alloc_here[r] |=> !entry_valid[r]);

    owner_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_valid[r] && !free_here[r] |=> entry_valid[r] && $stable(
        entry_owner[r]
    ));

    // discard flag
    discard_marks_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_valid[r] && !free_here[r] && (discard_here[r] || kill_here[r]) |=> entry_discard[r]);

    discard_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_valid[r] && entry_discard[r] && !free_here[r] |=> entry_discard[r]);

    discard_only_on_request :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_valid[r] && !free_here[r] && !discard_here[r] && !kill_here[r] |=> $stable(
        entry_discard[r]
    ));

    discard_idle_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        !alloc_here[r] && (!entry_valid[r] || free_here[r]) |=> $stable(
        entry_discard[r]
    ));
  end

endmodule

module tvn_ctx_tracker
  import tvn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    tvn_read_alloc_if.ctx read_alloc,
    tvn_read_lookup_if.ctx read_lookup,
    input logic alloc_live,
    input logic kill_valid,
    input tag_t kill_tag,
    input gen_t kill_gen,
    output logic alloc_take,
    output logic allocated
);

  read_entry_t entries[ReadIdCount];
  logic [ReadIdCount-1:0] entry_valid;
  logic free_found;
  read_id_t free_id;

  for (genvar r = 0; r < ReadIdCount; r++) begin : g_valid
    assign entry_valid[r] = entries[r].valid;
  end

  // lowest free read ID
  always_comb begin
    free_found = 1'b0;
    free_id = '0;
    for (int r = ReadIdCount - 1; r >= 0; r--) begin
      if (!entry_valid[r]) begin
        free_found = 1'b1;
        free_id = read_id_t'(r);
      end
    end
  end

  assign read_alloc.ready = rst_n && free_found;
  assign read_alloc.read_id = free_id;
  assign alloc_take = read_alloc.valid && read_alloc.ready;
  assign allocated = |entry_valid;

  assign read_lookup.entry = entries[read_lookup.id];

  // allocation lands on a free entry, so it never meets a free or a discard,
  // and a discard request in its cycle leaves the new read alone
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int r = 0; r < ReadIdCount; r++) begin
        entries[r] <= '0;
      end
    end else begin
      for (int r = 0; r < ReadIdCount; r++) begin
        if (alloc_take && free_id == read_id_t'(r)) begin
          entries[r].valid <= 1'b1;
          entries[r].discard <= !alloc_live;
          entries[r].tag <= read_alloc.tag;
          entries[r].gen <= read_alloc.gen;
          entries[r].kind <= read_alloc.kind;
          entries[r].tier <= read_alloc.tier;
          entries[r].aux <= read_alloc.aux;
        end else if (read_lookup.free_valid && read_lookup.free_id == read_id_t'(r)) begin
          entries[r].valid <= 1'b0;
        end else if (entries[r].valid) begin
          if (read_alloc.discard_valid && read_alloc.discard_id == read_id_t'(r)) begin
            entries[r].discard <= 1'b1;
          end
          if (kill_valid && entries[r].tag == kill_tag && entries[r].gen == kill_gen) begin
            entries[r].discard <= 1'b1;
          end
          if (read_alloc.discard_request_valid && entries[r].tag == read_alloc.discard_tag
              && entries[r].gen == read_alloc.discard_gen) begin
            entries[r].discard <= 1'b1;
          end
        end
      end
    end
  end

endmodule

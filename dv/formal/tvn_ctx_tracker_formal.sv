module tvn_ctx_tracker_formal
  import tvn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic alloc_valid,
    input tag_t alloc_tag,
    input gen_t alloc_gen,
    input read_kind_e alloc_kind,
    input tier_e alloc_tier,
    input read_aux_t alloc_aux,
    input logic alloc_live,
    input logic discard_valid,
    input read_id_t discard_id,
    input logic discard_request_valid,
    input tag_t discard_tag,
    input gen_t discard_gen,
    input read_id_t lookup_id,
    input logic free_valid,
    input read_id_t free_id,
    input logic kill_valid,
    input tag_t kill_tag,
    input gen_t kill_gen
);

  tvn_read_alloc_if read_alloc ();
  tvn_read_lookup_if read_lookup ();

  logic alloc_take;
  logic allocated;

  tvn_ctx_tracker u_tracker (
      .clk(clk),
      .rst_n(rst_n),
      .read_alloc(read_alloc),
      .read_lookup(read_lookup),
      .alloc_live(alloc_live),
      .kill_valid(kill_valid),
      .kill_tag(kill_tag),
      .kill_gen(kill_gen),
      .alloc_take(alloc_take),
      .allocated(allocated)
  );

  assign read_alloc.valid = alloc_valid;
  assign read_alloc.tag = alloc_tag;
  assign read_alloc.gen = alloc_gen;
  assign read_alloc.kind = alloc_kind;
  assign read_alloc.tier = alloc_tier;
  assign read_alloc.aux = alloc_aux;
  assign read_alloc.discard_valid = discard_valid;
  assign read_alloc.discard_id = discard_id;
  assign read_alloc.discard_request_valid = discard_request_valid;
  assign read_alloc.discard_tag = discard_tag;
  assign read_alloc.discard_gen = discard_gen;
  assign read_lookup.id = lookup_id;
  assign read_lookup.free_valid = free_valid;
  assign read_lookup.free_id = free_id;

  logic started = 1'b1;
  logic [ReadIdCount-1:0] expected_valid;
  logic [ReadIdCount-1:0] expected_discard;
  tag_t expected_tag[ReadIdCount];
  gen_t expected_gen[ReadIdCount];
  read_kind_e expected_kind[ReadIdCount];
  tier_e expected_tier[ReadIdCount];
  read_aux_t expected_aux[ReadIdCount];
  logic [ReadIdCount-1:0] request_hits;
  logic alloc_fire;
  read_id_t alloc_id;
  logic free_of_allocated;

  assign alloc_fire = read_alloc.valid && read_alloc.ready;
  assign alloc_id = read_alloc.read_id;
  assign free_of_allocated = free_valid && expected_valid[free_id];

  // Only the solver sees the initial value of started. It forces a reset in
  // the first cycle, and rst_n stays free after that to reset mid-traffic.
  always_ff @(posedge clk) started <= 1'b0;

  always_comb begin
    if (started) assume (!rst_n);
  end

  // reads of the request named by a discard request
  for (genvar r = 0; r < ReadIdCount; r++) begin : g_request
    assign request_hits[r] = discard_request_valid && expected_valid[r]
        && expected_tag[r] == discard_tag && expected_gen[r] == discard_gen;
  end

  // reference table, where a discard lands only on an allocated entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_valid   <= '0;
      expected_discard <= '0;
    end else begin
      for (int r = 0; r < ReadIdCount; r++) begin
        if (alloc_fire && alloc_id == read_id_t'(r)) begin
          expected_valid[r]   <= 1'b1;
          expected_discard[r] <= !alloc_live;
        end else if (free_valid && free_id == read_id_t'(r)) begin
          expected_valid[r] <= 1'b0;
        end else if (expected_valid[r]) begin
          if ((discard_valid && discard_id == read_id_t'(r)) || request_hits[r] ||
              (kill_valid && expected_tag[r] == kill_tag && expected_gen[r] == kill_gen)) begin
            expected_discard[r] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < ReadIdCount; r++) begin
      if (alloc_fire && alloc_id == read_id_t'(r)) begin
        expected_tag[r]  <= alloc_tag;
        expected_gen[r]  <= alloc_gen;
        expected_kind[r] <= alloc_kind;
        expected_tier[r] <= alloc_tier;
        expected_aux[r]  <= alloc_aux;
      end
    end
  end

  // allocation
  always_comb begin
    if (rst_n) begin
      never_allocated_twice : assert (!alloc_fire || !expected_valid[alloc_id]);
      ready_while_any_free : assert (read_alloc.ready == (expected_valid != '1));
      take_is_handshake : assert (alloc_take == alloc_fire);
      allocated_flag : assert (allocated == (expected_valid != '0));
    end else begin
      closed_in_reset : assert (!read_alloc.ready);
    end
  end

  // every entry against the reference
  for (genvar r = 0; r < ReadIdCount; r++) begin : g_entry
    always_comb begin
      if (rst_n) begin
        valid_matches : assert (u_tracker.entries[r].valid == expected_valid[r]);
        discard_matches : assert (u_tracker.entries[r].discard == expected_discard[r]);
        if (expected_valid[r]) begin
          owner_matches :
          assert (u_tracker.entries[r].tag == expected_tag[r] &&
              u_tracker.entries[r].gen == expected_gen[r] &&
              u_tracker.entries[r].kind == expected_kind[r] &&
              u_tracker.entries[r].tier == expected_tier[r] &&
              u_tracker.entries[r].aux == expected_aux[r]);
        end
      end
    end
  end

  // lookup as seen by the syndrome unit
  always_comb begin
    if (rst_n) begin
      lookup_valid : assert (read_lookup.entry.valid == expected_valid[lookup_id]);
      if (expected_valid[lookup_id]) begin
        lookup_entry :
        assert (read_lookup.entry.discard == expected_discard[lookup_id] &&
            read_lookup.entry.tag == expected_tag[lookup_id] &&
            read_lookup.entry.gen == expected_gen[lookup_id] &&
            read_lookup.entry.kind == expected_kind[lookup_id] &&
            read_lookup.entry.tier == expected_tier[lookup_id] &&
            read_lookup.entry.aux == expected_aux[lookup_id]);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (expected_valid == '1);
      cover (free_of_allocated && alloc_fire);
      cover (kill_valid && read_lookup.entry.valid && read_lookup.entry.discard);
      cover ($countones(
          request_hits
      ) >= 3 && alloc_fire && alloc_tag == discard_tag && alloc_gen == discard_gen);
    end
  end

endmodule

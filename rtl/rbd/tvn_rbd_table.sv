module tvn_rbd_table
  import tvn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic member_read,
    input logic member_write,
    input logic [StripeWidth+MemberWidth-1:0] member_addr,
    input logic count_write,
    input stripe_t count_index,
    input logic page_bits_write,
    input logic [DieWidth+PageAddrWidth-1:0] wdata,
    output logic [ApbDataWidth-1:0] member_rdata,

    output logic [StripeCount-1:0][MemberCountWidth-1:0] member_count,
    output logic [StripeCount-1:0][WriteCountWidth-1:0] write_count,
    output logic [PageBitsWidth-1:0] page_bits,
    output logic [StripeCount-1:0] descriptor_write,

    input logic    accept_valid,
    input tag_t    accept_tag,
    input stripe_t accept_stripe,

    input  tag_t    check_tag  [RebuildSlotCount],
    input  stripe_t check_stripe[RebuildSlotCount],
    output logic [RebuildSlotCount-1:0] sample_equal,

    input logic [RebuildSlotCount-1:0] fetch_request,
    input logic [StripeWidth+MemberWidth-1:0] fetch_addr[RebuildSlotCount],
    output logic [RebuildSlotCount-1:0] fetch_grant,
    output logic fetch_valid,
    output rebuild_slot_t fetch_slot,
    output logic [DieWidth-1:0] fetch_die,
    output logic [PageAddrWidth-1:0] fetch_block
);

  localparam int unsigned WordWidth = DieWidth + PageAddrWidth;
  localparam int unsigned Depth = StripeCount * MembersMax;
  localparam int unsigned AddrWidth = StripeWidth + MemberWidth;

  logic [WriteCountWidth-1:0] sample[TagCount];
  logic register_access;
  logic fetch_any;
  rebuild_slot_t fetch_pick;
  rebuild_slot_t fetch_last;
  logic ram_en;
  logic [AddrWidth-1:0] ram_addr;
  logic [WordWidth-1:0] ram_rdata;

  // descriptor writes that move a write count
  always_comb begin
    for (int d = 0; d < StripeCount; d++) begin
      descriptor_write[d] = page_bits_write ||
          (member_write && member_addr[AddrWidth-1-:StripeWidth] == stripe_t'(d)) ||
          (count_write && count_index == stripe_t'(d));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      member_count <= '0;
      write_count <= '0;
      page_bits <= '0;
    end else begin
      for (int d = 0; d < StripeCount; d++) begin
        if (descriptor_write[d]) begin
          write_count[d] <= write_count[d] + 1'b1;
        end
        if (count_write && count_index == stripe_t'(d)) begin
          member_count[d] <= wdata[MemberCountWidth-1:0];
        end
      end
      if (page_bits_write) begin
        page_bits <= wdata[PageBitsWidth-1:0];
      end
    end
  end

  // write-count sample of every accepted command
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < TagCount; t++) begin
        sample[t] <= '0;
      end
    end else if (accept_valid) begin
      sample[accept_tag] <= write_count[accept_stripe];
    end
  end

  for (genvar s = 0; s < RebuildSlotCount; s++) begin : g_check
    assign sample_equal[s] = sample[check_tag[s]] == write_count[check_stripe[s]];
  end

  // Register access owns the RAM in its strobe cycle, so its read data is
  // always on the RAM output in the next cycle. Member fetches of the two
  // slots take the other cycles in turn.
  assign register_access = member_read || member_write;
  assign fetch_any = !register_access && |fetch_request;

  always_comb begin
    fetch_pick = fetch_request[0] ? rebuild_slot_t'(0) : rebuild_slot_t'(1);
    if (&fetch_request) begin
      fetch_pick = ~fetch_last;
    end
  end

  always_comb begin
    fetch_grant = '0;
    fetch_grant[fetch_pick] = fetch_any;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid <= 1'b0;
      fetch_last  <= '0;
    end else begin
      fetch_valid <= fetch_any;
      if (fetch_any) begin
        fetch_last <= fetch_pick;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_any) begin
      fetch_slot <= fetch_pick;
    end
  end

  assign ram_en   = register_access || fetch_any;
  assign ram_addr = register_access ? member_addr : fetch_addr[fetch_pick];

  tvn_ram_sp #(
      .Width(WordWidth),
      .Depth(Depth)
  ) u_members (
      .clk(clk),
      .en(ram_en),
      .we(member_write),
      .addr(ram_addr),
      .wdata(wdata),
      .rdata(ram_rdata)
  );

  assign member_rdata = ApbDataWidth'(ram_rdata);
  assign fetch_die = ram_rdata[WordWidth-1-:DieWidth];
  assign fetch_block = ram_rdata[PageAddrWidth-1:0];

endmodule

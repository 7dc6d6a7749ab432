// register access to the stripe descriptors and the page-bits register
interface tvn_rbd_regs_if;
  import tvn_pkg::*;

  logic member_read;
  logic member_write;
  logic [StripeWidth+MemberWidth-1:0] member_addr;
  logic count_write;
  stripe_t count_index;
  logic page_bits_write;
  logic [ApbDataWidth-1:0] wdata;
  logic [ApbDataWidth-1:0] member_rdata;

  logic [StripeCount-1:0][MemberCountWidth-1:0] member_count;
  logic [StripeCount-1:0][WriteCountWidth-1:0] write_count;
  logic [PageBitsWidth-1:0] page_bits;
  logic [StripeCount-1:0] stripe_busy;
  logic [RebuildSlotCount-1:0] slot_busy;

  modport regs(
      output member_read,
      output member_write,
      output member_addr,
      output count_write,
      output count_index,
      output page_bits_write,
      output wdata,
      input member_rdata,
      input member_count,
      input write_count,
      input page_bits,
      input stripe_busy,
      input slot_busy
  );
  modport rbd(
      input member_read,
      input member_write,
      input member_addr,
      input count_write,
      input count_index,
      input page_bits_write,
      input wdata,
      output member_rdata,
      output member_count,
      output write_count,
      output page_bits,
      output stripe_busy,
      output slot_busy
  );
endinterface

module tvn_rbd_lint_top
  import tvn_pkg::*;
#(
    parameter int unsigned Z = 512
) (
    input logic clk,
    input logic rst_n,

    input  logic                              reserve_valid,
    output logic                              reserve_ready,
    input  tag_t                              reserve_tag,
    input  gen_t                              reserve_gen,
    input  logic          [     DieWidth-1:0] reserve_die,
    input  logic          [PageAddrWidth-1:0] reserve_page_addr,
    input  logic          [PageTypeWidth-1:0] reserve_page_type,
    input  stripe_t                           reserve_stripe_index,
    output rebuild_slot_t                     reserve_grant,

    output logic                                peer_req_valid,
    input  logic                                peer_req_ready,
    output logic                                peer_req_fail,
    output tag_t                                peer_req_tag,
    output gen_t                                peer_req_gen,
    output rebuild_slot_t                       peer_req_slot,
    output member_t                             peer_req_member,
    output logic          [       DieWidth-1:0] peer_req_die,
    output logic          [  PageAddrWidth-1:0] peer_req_page_addr,
    output logic          [RetryEntryWidth-1:0] peer_req_attempt,
    input  logic                                peer_outcome_valid,
    input  tag_t                                peer_outcome_tag,
    input  gen_t                                peer_outcome_gen,
    input  rebuild_slot_t                       peer_outcome_slot,
    input  member_t                             peer_outcome_member,
    input  logic                                peer_outcome_erased,
    input  rebuild_slot_t                       peer_lookup_slot,
    input  member_t                             peer_lookup_member,
    output logic          [       DieWidth-1:0] peer_lookup_die,
    output logic          [  PageAddrWidth-1:0] peer_lookup_page_addr,

    input logic                            accumulate_valid,
    input tag_t                            accumulate_tag,
    input gen_t                            accumulate_gen,
    input rebuild_slot_t                   accumulate_slot,
    input member_t                         accumulate_member,
    input logic          [StreamWidth-1:0] accumulate_data,
    input logic                            accumulate_last,

    output logic                                rebuilt_header_valid,
    input  logic                                rebuilt_header_ready,
    output source_header_t                      rebuilt_header,
    output logic                                rebuilt_data_valid,
    input  logic                                rebuilt_data_ready,
    output logic           [             Z-1:0] rebuilt_data,
    output logic                                rebuilt_data_last,
    output logic           [CorrCountWidth-1:0] rebuilt_corrected,

    input  logic                                                        regs_member_read,
    input  logic                                                        regs_member_write,
    input  logic    [StripeWidth+MemberWidth-1:0]                       regs_member_addr,
    input  logic                                                        regs_count_write,
    input  stripe_t                                                     regs_count_index,
    input  logic                                                        regs_page_bits_write,
    input  logic    [           ApbDataWidth-1:0]                       regs_wdata,
    output logic    [           ApbDataWidth-1:0]                       regs_member_rdata,
    output logic    [            StripeCount-1:0][MemberCountWidth-1:0] regs_member_count,
    output logic    [            StripeCount-1:0][ WriteCountWidth-1:0] regs_write_count,
    output logic    [          PageBitsWidth-1:0]                       regs_page_bits,
    output logic    [            StripeCount-1:0]                       regs_stripe_busy,
    output logic    [       RebuildSlotCount-1:0]                       regs_slot_busy,

    input logic    accept_valid,
    input tag_t    accept_tag,
    input stripe_t accept_stripe_index,

    input  logic                kill_valid,
    input  tag_t                kill_tag,
    input  gen_t                kill_gen,
    output logic [TagCount-1:0] kill_busy,

    input  config_t              cfg,
    input  logic                 idle,
    input  logic    [TagWidth:0] busy_count,
    output logic                 regs_idle,
    output logic    [TagWidth:0] regs_busy_count,
    output events_t              events
);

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
  assign reserve_ready = reserve.ready;
  assign reserve_grant = reserve.grant;

  assign peer.req_ready = peer_req_ready;
  assign peer_req_valid = peer.req_valid;
  assign peer_req_fail = peer.req_fail;
  assign peer_req_tag = peer.req_tag;
  assign peer_req_gen = peer.req_gen;
  assign peer_req_slot = peer.req_slot;
  assign peer_req_member = peer.req_member;
  assign peer_req_die = peer.req_die;
  assign peer_req_page_addr = peer.req_page_addr;
  assign peer_req_attempt = peer.req_attempt;
  assign peer.outcome_valid = peer_outcome_valid;
  assign peer.outcome_tag = peer_outcome_tag;
  assign peer.outcome_gen = peer_outcome_gen;
  assign peer.outcome_slot = peer_outcome_slot;
  assign peer.outcome_member = peer_outcome_member;
  assign peer.outcome_erased = peer_outcome_erased;
  assign peer.lookup_slot = peer_lookup_slot;
  assign peer.lookup_member = peer_lookup_member;
  assign peer_lookup_die = peer.lookup_die;
  assign peer_lookup_page_addr = peer.lookup_page_addr;

  assign accumulate.valid = accumulate_valid;
  assign accumulate.tag = accumulate_tag;
  assign accumulate.gen = accumulate_gen;
  assign accumulate.slot = accumulate_slot;
  assign accumulate.member = accumulate_member;
  assign accumulate.data = accumulate_data;
  assign accumulate.last = accumulate_last;

  assign rebuilt.header_ready = rebuilt_header_ready;
  assign rebuilt.data_ready = rebuilt_data_ready;
  assign rebuilt_header_valid = rebuilt.header_valid;
  assign rebuilt_header = rebuilt.header;
  assign rebuilt_data_valid = rebuilt.data_valid;
  assign rebuilt_data = rebuilt.data;
  assign rebuilt_data_last = rebuilt.data_last;
  assign rebuilt_corrected = rebuilt.corrected;

  assign regs.member_read = regs_member_read;
  assign regs.member_write = regs_member_write;
  assign regs.member_addr = regs_member_addr;
  assign regs.count_write = regs_count_write;
  assign regs.count_index = regs_count_index;
  assign regs.page_bits_write = regs_page_bits_write;
  assign regs.wdata = regs_wdata;
  assign regs_member_rdata = regs.member_rdata;
  assign regs_member_count = regs.member_count;
  assign regs_write_count = regs.write_count;
  assign regs_page_bits = regs.page_bits;
  assign regs_stripe_busy = regs.stripe_busy;
  assign regs_slot_busy = regs.slot_busy;

  assign accept.valid = accept_valid;
  assign accept.tag = accept_tag;
  assign accept.stripe_index = accept_stripe_index;

  assign kill.valid = kill_valid;
  assign kill.tag = kill_tag;
  assign kill.gen = kill_gen;
  assign kill_busy = kill.busy;

  assign config_bus.cfg = cfg;
  assign config_bus.idle = idle;
  assign config_bus.busy_count = busy_count;
  assign regs_idle = config_bus.idle;
  assign regs_busy_count = config_bus.busy_count;
  assign events = event_bus.events;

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

endmodule

// a clean peer word streamed from the output unit into a rebuild slot, no backpressure
interface tvn_accumulate_if;
  import tvn_pkg::*;

  logic valid;
  tag_t tag;
  gen_t gen;
  rebuild_slot_t slot;
  member_t member;
  logic [StreamWidth-1:0] data;
  logic last;

  modport out(output valid, output tag, output gen, output slot, output member, output data,
              output last);
  modport rbd(input valid, input tag, input gen, input slot, input member, input data,
              input last);
endinterface

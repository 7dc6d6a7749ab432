// one column of hard bits or soft counts toward the LLR mapper
interface tvn_map_if #(
    parameter int unsigned Z = 512
);
  import tvn_pkg::*;

  localparam int unsigned ColWidth = $clog2(tvn_code_pkg::BaseCols);

  logic valid;
  logic ready;
  logic slot;
  logic [ColWidth-1:0] col;
  logic last;
  depth_e depth;
  logic [PageTypeWidth-1:0] page_type;
  logic [WlGroupWidth-1:0] wl_group;
  logic [Z*SoftCountWidth-1:0] cells;

  modport source(
      output valid,
      output slot,
      output col,
      output last,
      output depth,
      output page_type,
      output wl_group,
      output cells,
      input ready
  );
  modport mapper(
      input valid,
      input slot,
      input col,
      input last,
      input depth,
      input page_type,
      input wl_group,
      input cells,
      output ready
  );
endinterface

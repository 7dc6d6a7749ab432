// a decoded codeword offered to the output unit: header, then the information columns
interface tvn_source_if #(
    parameter int unsigned Z = 512
);
  import tvn_pkg::*;

  logic header_valid;
  logic header_ready;
  source_header_t header;

  logic data_valid;
  logic data_ready;
  logic [Z-1:0] data;
  logic data_last;
  logic [CorrCountWidth-1:0] corrected;

  modport source(
      output header_valid,
      output header,
      input header_ready,
      output data_valid,
      output data,
      output data_last,
      output corrected,
      input data_ready
  );
  modport sink(
      input header_valid,
      input header,
      output header_ready,
      input data_valid,
      input data,
      input data_last,
      input corrected,
      output data_ready
  );
endinterface

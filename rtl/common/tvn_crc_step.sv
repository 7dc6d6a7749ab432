module tvn_crc_step
  import tvn_pkg::*;
#(
    parameter int unsigned Width = 128
) (
    input  logic [CrcWidth-1:0] state,
    input  logic [   Width-1:0] data,
    output logic [CrcWidth-1:0] state_term,
    output logic [CrcWidth-1:0] data_term
);

  typedef logic [CrcWidth-1:0][CrcWidth-1:0] square_matrix_t;
  typedef logic [CrcWidth-1:0][Width-1:0] data_matrix_t;

  // crc after Width bits, old-state part
  function automatic square_matrix_t state_matrix();
    square_matrix_t crc;
    logic [CrcWidth-1:0] feedback;
    for (int k = 0; k < CrcWidth; k++) begin
      crc[k] = CrcWidth'(1) << k;
    end
    for (int j = 0; j < Width; j++) begin
      feedback = crc[31];
      for (int k = CrcWidth - 1; k > 0; k--) begin
        crc[k] = crc[k-1] ^ (CrcPoly[k] ? feedback : '0);
      end
      crc[0] = CrcPoly[0] ? feedback : '0;
    end
    return crc;
  endfunction

  // crc after Width bits, data part, data bit 0 first
  function automatic data_matrix_t data_matrix();
    data_matrix_t crc;
    logic [Width-1:0] feedback;
    for (int k = 0; k < CrcWidth; k++) begin
      crc[k] = '0;
    end
    for (int j = 0; j < Width; j++) begin
      feedback = crc[31] ^ (Width'(1) << j);
      for (int k = CrcWidth - 1; k > 0; k--) begin
        crc[k] = crc[k-1] ^ (CrcPoly[k] ? feedback : '0);
      end
      crc[0] = CrcPoly[0] ? feedback : '0;
    end
    return crc;
  endfunction

  localparam square_matrix_t StateMatrix = state_matrix();
  localparam data_matrix_t DataMatrix = data_matrix();

  for (genvar k = 0; k < CrcWidth; k++) begin : g_terms
    assign state_term[k] = ^(state & StateMatrix[k]);
    assign data_term[k]  = ^(data & DataMatrix[k]);
  end

endmodule

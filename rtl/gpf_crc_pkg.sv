// CRC-32 of the output frames, 64 or 32 data bits a cycle.
package gpf_crc_pkg;

  import gpf_pkg::WordW;
  import gpf_pkg::CrcW;

  localparam logic [CrcW-1:0] CrcPoly = 32'hEDB88320;  // Ethernet, reflected

  // CRC-32 MATRICES
  // The serial loop runs at elaboration only. Each row of a matrix holds the
  // state and data bits that feed one bit of the next state.
  function automatic logic [CrcW-1:0] crc_serial(logic [CrcW-1:0] crc, logic [WordW-1:0] data,
                                                 int unsigned bits);
    logic feedback;
    for (int unsigned i = 0; i < bits; i++) begin
      feedback = crc[0] ^ data[i];
      crc = crc >> 1;
      if (feedback) crc = crc ^ CrcPoly;
    end
    return crc;
  endfunction

  function automatic logic [CrcW-1:0][CrcW+WordW-1:0] crc_matrix(int unsigned bits);
    logic [CrcW-1:0][CrcW+WordW-1:0] matrix;
    logic [CrcW+WordW-1:0] unit;
    logic [CrcW-1:0] column;
    matrix = '0;
    for (int unsigned k = 0; k < CrcW + bits; k++) begin
      unit   = (CrcW + WordW)'(1) << k;
      column = crc_serial(unit[CrcW-1:0], unit[CrcW+:WordW], bits);
      for (int unsigned i = 0; i < CrcW; i++) matrix[i][k] = column[i];
    end
    return matrix;
  endfunction

  localparam logic [CrcW-1:0][CrcW+WordW-1:0] Crc64Matrix = crc_matrix(64);
  localparam logic [CrcW-1:0][CrcW+WordW-1:0] Crc32Matrix = crc_matrix(32);

  // ONE STEP
  function automatic logic [CrcW-1:0] crc_step64(logic [CrcW-1:0] crc, logic [WordW-1:0] data);
    logic [CrcW-1:0] next;
    for (int unsigned i = 0; i < CrcW; i++) next[i] = ^(Crc64Matrix[i] &{data, crc});
    return next;
  endfunction

  function automatic logic [CrcW-1:0] crc_step32(logic [CrcW-1:0] crc, logic [CrcW-1:0] data);
    logic [CrcW-1:0] next;
    for (int unsigned i = 0; i < CrcW; i++) begin
      next[i] = ^(Crc32Matrix[i] &{(WordW)'(data), crc});
    end
    return next;
  endfunction

endpackage

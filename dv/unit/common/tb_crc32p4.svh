// CRC-32P4 bit by bit from its parameters, bytes of each word from bits 7:0 up. The register
// starts from the connection ID, and the caller applies the final XOR with crc32p4_final.

function automatic logic [31:0] crc32p4_reflect(logic [31:0] value);
  /* verilator no_inline_task */
  logic [31:0] result;
  for (int b = 0; b < 32; b++) result[b] = value[31-b];
  return result;
endfunction

function automatic logic [31:0] crc32p4_byte(logic [31:0] crc, logic [7:0] data);
  /* verilator no_inline_task */
  logic [31:0] value;
  value = crc ^ {24'd0, data};
  for (int b = 0; b < 8; b++) begin
    if (value[0]) value = (value >> 1) ^ crc32p4_reflect(ery_pkg::Crc32P4Poly);
    else value = value >> 1;
  end
  return value;
endfunction

function automatic logic [31:0] crc32p4_word(logic [31:0] crc, logic [31:0] word);
  /* verilator no_inline_task */
  logic [31:0] value;
  value = crc;
  for (int b = 0; b < 4; b++) value = crc32p4_byte(value, 8'(word >> (8 * b)));
  return value;
endfunction

function automatic logic [31:0] crc32p4_final(logic [31:0] crc);
  /* verilator no_inline_task */
  return crc ^ 32'hFFFF_FFFF;
endfunction

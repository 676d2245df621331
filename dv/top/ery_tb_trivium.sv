module ery_tb_trivium;

  import ery_tb_pkg::*;

  localparam int unsigned SetupRounds = 1152;

  // state bits s1 to s288 at their own index
  logic [288:1] state;
  logic [79:0] session_key;
  logic [79:0] session_iv;
  bit session_open;
  longint unsigned position;

  // keystream bits taken under every IV seen, and the IVs in order
  logic [79:0] used_ivs[$];
  longint unsigned used_upto[$];
  logic [79:0] iv_history[$];
  int unsigned reuse_errors;

  // one round is the keystream bit of a state, then the advance of that state; two functions,
  // since Icarus takes no function outputs
  function automatic logic keystream(logic [288:1] s);
    return s[66] ^ s[93] ^ s[162] ^ s[177] ^ s[243] ^ s[288];
  endfunction

  function automatic logic [288:1] advance(logic [288:1] s);
    logic t1;
    logic t2;
    logic t3;
    t1 = s[66] ^ s[93];
    t2 = s[162] ^ s[177];
    t3 = s[243] ^ s[288];
    t1 = t1 ^ (s[91] & s[92]) ^ s[171];
    t2 = t2 ^ (s[175] & s[176]) ^ s[264];
    t3 = t3 ^ (s[286] & s[287]) ^ s[69];
    s[93:1] = {s[92:1], t3};
    s[177:94] = {s[176:94], t1};
    s[288:178] = {s[287:178], t2};
    return s;
  endfunction

  // bit j-1 of key and iv is K(j) and IV(j)
  function automatic logic [288:1] setup(logic [79:0] key, logic [79:0] iv);
    logic [288:1] s;
    s = '0;
    s[80:1] = key;
    s[173:94] = iv;
    s[288:286] = 3'b111;
    for (int i = 0; i < SetupRounds; i++) s = advance(s);
    return s;
  endfunction

  function automatic void start_session(logic [79:0] key, logic [79:0] iv);
    foreach (iv_history[i]) begin
      if (iv_history[i] == iv) begin
        reuse_errors++;
        tb_fail($sformatf("trivium: IV %020h used again, first as IV %0d of %0d", iv, i,
                          iv_history.size()));
        break;
      end
    end
    iv_history.push_back(iv);
    state = setup(key, iv);
    session_key = key;
    session_iv = iv;
    session_open = 1'b1;
    position = 0;
  endfunction

  // z(2i+1) enciphers TDI and z(2i+2) deciphers TDO of shift i; tasks, since Icarus takes no
  // function outputs
  task automatic next_pair(output logic z_in, output logic z_out);
    int slot;
    if (!session_open) begin
      tb_fail("trivium: keystream taken with no session");
      z_in = 1'b0;
      z_out = 1'b0;
      return;
    end
    z_in = keystream(state);
    state = advance(state);
    z_out = keystream(state);
    state = advance(state);
    position += 2;
    slot = -1;
    foreach (used_ivs[i]) if (used_ivs[i] == session_iv) slot = i;
    if (slot < 0) begin
      used_ivs.push_back(session_iv);
      used_upto.push_back(position);
    end else if (position <= used_upto[slot]) begin
      reuse_errors++;
      tb_fail($sformatf("trivium: keystream position %0d under IV %020h used twice", position,
                        session_iv));
    end else begin
      used_upto[slot] = position;
    end
  endtask

  task automatic pairs(int unsigned count, output logic [127:0] z_in, output logic [127:0] z_out);
    logic bit_in;
    logic bit_out;
    z_in = '0;
    z_out = '0;
    for (int i = 0; i < count; i++) begin
      next_pair(bit_in, bit_out);
      z_in[i]  = bit_in;
      z_out[i] = bit_out;
    end
  endtask

  // published vectors give key and IV as bytes whose little-endian value holds K80 at bit 0
  function automatic logic [79:0] from_vector(logic [79:0] text);
    logic [79:0] value;
    logic [79:0] bits;
    for (int i = 0; i < 10; i++) value[8*i+:8] = text[79-8*i-:8];
    for (int j = 0; j < 80; j++) bits[j] = value[79-j];
    return bits;
  endfunction

  // the model against the published vectors; returns the number checked
  function automatic int unsigned self_check(string path);
    int fd;
    int count;
    string line;
    string word;
    logic [79:0] key_text;
    logic [79:0] iv_text;
    logic [127:0] stream;
    logic [288:1] s;
    logic z;
    int unsigned checked;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_fail({"trivium: no vector file ", path});
      return 0;
    end
    checked = 0;
    while ($fgets(line, fd) != 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      count = $sscanf(line, "%s %h %h %h", word, key_text, iv_text, stream);
      if (count != 4 || word != "vector") continue;
      s = setup(from_vector(key_text), from_vector(iv_text));
      for (int n = 0; n < 16; n++) begin
        for (int b = 0; b < 8; b++) begin
          z = keystream(s);
          s = advance(s);
          if (z !== stream[127-8*n-7+b]) begin
            tb_fail($sformatf("trivium: vector %0d keystream bit %0d is %0b", checked, 8 * n + b,
                              z));
            n = 16;
            break;
          end
        end
      end
      checked++;
    end
    $fclose(fd);
    if (checked == 0) tb_fail("trivium: no vector in the file");
    return checked;
  endfunction

endmodule

class gw_tb_mem;
  bit [127:0] words[bit [27:0]];

  // unwritten memory reads as a fixed function of the address
  static function bit [7:0] pattern(bit [31:0] address);
    bit [31:0] mixed;
    mixed = (address ^ 32'h5bd1_e995) * 32'h9e37_79b1;
    return mixed[31:24] ^ mixed[15:8];
  endfunction

  function bit [127:0] read_word(bit [31:0] address);
    bit [27:0] index = address[31:4];
    bit [127:0] data;
    if (words.exists(index)) return words[index];
    for (int i = 0; i < 16; i++) data[i*8+:8] = pattern({index, 4'(i)});
    return data;
  endfunction

  function void write_word(bit [31:0] address, bit [127:0] data, bit [15:0] strobe);
    bit [127:0] word = read_word(address);
    for (int i = 0; i < 16; i++) if (strobe[i]) word[i*8+:8] = data[i*8+:8];
    words[address[31:4]] = word;
  endfunction

  function bit [7:0] read_byte(bit [31:0] address);
    bit [127:0] word = read_word(address);
    return word[address[3:0]*8+:8];
  endfunction

  function void write_byte(bit [31:0] address, bit [7:0] value);
    bit [127:0] data;
    data[address[3:0]*8+:8] = value;
    write_word(address, data, 16'(1) << address[3:0]);
  endfunction

  function void clear();
    words.delete();
  endfunction
endclass

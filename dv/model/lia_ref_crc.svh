class lia_ref_crc;

  // reflected polynomial of IEEE 802.3, one byte at a time, lowest byte of each word first
  static function bit [31:0] crc32(bit [31:0] words[$]);
    bit [31:0] crc;
    bit [ 7:0] data;
    crc = 32'hFFFF_FFFF;
    foreach (words[w]) begin
      for (int b = 0; b < 4; b++) begin
        data = words[w][8*b+:8];
        crc  = crc ^ {24'h0, data};
        for (int k = 0; k < 8; k++) begin
          if (crc[0]) crc = (crc >> 1) ^ 32'hEDB8_8320;
          else crc = crc >> 1;
        end
      end
    end
    return ~crc;
  endfunction

endclass

module tb_crc;
  import lia_ref_pkg::*;

  initial begin
    string path;
    string line;
    int file;
    int cases;
    int failures;
    if (!$value$plusargs("CASES=%s", path)) path = "dv/tests/cases/crc32_cases.txt";
    file = $fopen(path, "r");
    if (file == 0) begin
      $display("TEST crc FAILED: cannot open %s", path);
      $fatal(1);
    end
    cases = 0;
    failures = 0;
    while ($fgets(
        line, file
    ) > 0) begin
      bit [31:0] expected;
      bit [31:0] seen;
      bit [31:0] words[$];
      int count;
      int offset;
      string field;
      if (line.len() < 8 || line.substr(0, 0) == "#") continue;
      words.delete();
      if ($sscanf(line, "%h %d", expected, count) != 2) begin
        $display("TEST crc FAILED: unparsed line %s", line);
        $fatal(1);
      end
      offset = 9;
      while (line.getc(offset) != " ") offset++;
      for (int i = 0; i < count; i++) begin
        bit [31:0] word;
        field = line.substr(offset + 1 + 9 * i, offset + 8 + 9 * i);
        if ($sscanf(field, "%h", word) != 1) begin
          $display("TEST crc FAILED: unparsed word %0d of %s", i, line);
          $fatal(1);
        end
        words.push_back(word);
      end
      seen = lia_ref_crc::crc32(words);
      cases++;
      if (seen !== expected) begin
        failures++;
        $display("crc case %0d: %0d words, expected %08h, model %08h", cases, count, expected,
                 seen);
      end
    end
    $fclose(file);
    if (cases < 10 || failures != 0) begin
      $display("TEST crc FAILED: %0d of %0d cases differ", failures, cases);
      $fatal(1);
    end
    $display("TEST crc PASSED");
    $finish;
  end
endmodule

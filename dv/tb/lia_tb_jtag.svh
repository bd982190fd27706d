class lia_tb_jtag;

  // pins, copied to and from the block by the testbench in the middle of every cycle
  logic tck;
  logic tms;
  logic tdi;
  logic trst_n;
  logic tdo;
  logic tdo_en;
  logic block_rst_n;
  int   block_cycle;
  event tick;


  localparam int MAX_DEVICES = 8;
  localparam logic [3:0] IR_CAPTURE = 4'b0101;
  localparam logic [3:0] IR_IDCODE = 4'h1;
  localparam logic [3:0] IR_ADDRESS = 4'h2;
  localparam logic [3:0] IR_WRITE = 4'h3;
  localparam logic [3:0] IR_READ = 4'h4;
  localparam logic [3:0] IR_WRITE_INC = 4'h5;
  localparam logic [3:0] IR_READ_INC = 4'h6;
  localparam logic [3:0] IR_BYPASS = 4'hF;

  typedef enum int {
    TLR,
    RTI,
    SEL_DR,
    CAP_DR,
    SH_DR,
    EX1_DR,
    PAU_DR,
    EX2_DR,
    UPD_DR,
    SEL_IR,
    CAP_IR,
    SH_IR,
    EX1_IR,
    PAU_IR,
    EX2_IR,
    UPD_IR
  } tap_state_e;

  typedef struct {
    int addr;
    bit [31:0] data;
    int at_cycle;
  } write_t;

  // driver settings
  int half_period = 8;
  int devices_before = 0;
  int devices_after = 0;
  bit check_tdo_en = 1;
  int errors = 0;
  int tdo_en_checks = 0;

  // other devices of the chain, permanently in bypass
  tap_state_e chain_state = TLR;
  bit [3:0] device_ir_shift[MAX_DEVICES];
  bit device_bypass[MAX_DEVICES];
  bit device_tdo[MAX_DEVICES];

  // reference of the block's own TAP
  tap_state_e dut_state = TLR;
  bit [3:0] dut_ir = IR_IDCODE;
  bit [3:0] dut_ir_shift;
  bit [31:0] dut_dr_shift;
  int dut_shift_count;
  bit [15:0] dut_addr = '0;
  bit chain_tdi = 0;
  bit release_edge = 0;
  bit trst_release_edge = 0;

  // committed writes, taken by the scoreboard
  write_t writes[$];

  // tallies for the cover points
  int rising_edges = 0;
  tap_state_e arc_state = TLR;
  bit arc_tms = 0;
  int ir_commits = 0;
  bit [3:0] ir_committed = IR_IDCODE;
  int chain_writes = 0;
  int first_cycle_edges = 0;
  int shift_dr_resets = 0;
  bit tms_run_from_shift_dr = 0;
  int reads = 0;
  int last_read_addr = -1;
  bit [31:0] last_read_data = '0;

  function new();
    tck = 0;
    tms = 1;
    tdi = 0;
    trst_n = 1;
  endfunction

  function tap_state_e next_state(tap_state_e state, bit tms_bit);
    case (state)
      TLR: return tms_bit ? TLR : RTI;
      RTI: return tms_bit ? SEL_DR : RTI;
      SEL_DR: return tms_bit ? SEL_IR : CAP_DR;
      CAP_DR: return tms_bit ? EX1_DR : SH_DR;
      SH_DR: return tms_bit ? EX1_DR : SH_DR;
      EX1_DR: return tms_bit ? UPD_DR : PAU_DR;
      PAU_DR: return tms_bit ? EX2_DR : PAU_DR;
      EX2_DR: return tms_bit ? UPD_DR : SH_DR;
      UPD_DR: return tms_bit ? SEL_DR : RTI;
      SEL_IR: return tms_bit ? TLR : CAP_IR;
      CAP_IR: return tms_bit ? EX1_IR : SH_IR;
      SH_IR: return tms_bit ? EX1_IR : SH_IR;
      EX1_IR: return tms_bit ? UPD_IR : PAU_IR;
      PAU_IR: return tms_bit ? EX2_IR : PAU_IR;
      EX2_IR: return tms_bit ? UPD_IR : SH_IR;
      default: return tms_bit ? SEL_DR : RTI;
    endcase
  endfunction

  function int dr_length(bit [3:0] ir);
    case (ir)
      IR_IDCODE: return 32;
      IR_ADDRESS: return 16;
      IR_WRITE, IR_READ, IR_WRITE_INC, IR_READ_INC: return 32;
      default: return 1;
    endcase
  endfunction

  function void dut_reset();
    dut_state = TLR;
    dut_ir = IR_IDCODE;
    dut_shift_count = 0;
  endfunction

  // block reset returns the reference to its reset state, address included
  task run();
    forever begin
      @(tick);
      if (!block_rst_n && !release_edge) begin
        dut_reset();
        dut_addr = '0;
      end
    end
  endtask

  function bit dut_tdi();
    return (devices_before > 0) ? device_tdo[devices_before-1] : chain_tdi;
  endfunction

  // rising TCK: every device takes TDI and TMS
  function bit rising_edge(bit tms_bit);
    bit chain_tdo;
    bit dut_in = dut_tdi();
    bit [MAX_DEVICES-1:0] device_in;
    int total = devices_before + devices_after;

    chain_tdo = (devices_after > 0) ? device_tdo[total-1] : tdo;
    for (int d = 0; d < total; d++) begin
      if (d == 0) device_in[d] = chain_tdi;
      else if (d == devices_before) device_in[d] = tdo;
      else device_in[d] = device_tdo[d-1];
    end
    if (devices_before == 0 && devices_after > 0) device_in[0] = tdo;

    // other devices
    for (int d = 0; d < total; d++) begin
      case (chain_state)
        CAP_IR:  device_ir_shift[d] = IR_CAPTURE;
        SH_IR:   device_ir_shift[d] = {device_in[d], device_ir_shift[d][3:1]};
        CAP_DR:  device_bypass[d] = 1'b0;
        SH_DR:   device_bypass[d] = device_in[d];
        default: ;
      endcase
    end
    chain_state = next_state(chain_state, tms_bit);

    // the block's TAP
    if (check_tdo_en && block_rst_n && trst_n) begin
      tdo_en_checks++;
      if (tdo_en !== (dut_state == SH_DR || dut_state == SH_IR)) begin
        errors++;
        $display("ERROR jtag: o_tdo_en %b in TAP state %s at cycle %0d", tdo_en, dut_state.name(),
                 block_cycle);
      end
    end
    if ((trst_n || trst_release_edge) && (block_rst_n || release_edge)) begin
      case (dut_state)
        CAP_IR: begin
          dut_ir_shift = IR_CAPTURE;
          dut_shift_count = 0;
        end
        SH_IR: begin
          dut_ir_shift = {dut_in, dut_ir_shift[3:1]};
          if (dut_shift_count < 63) dut_shift_count++;
        end
        CAP_DR: begin
          dut_dr_shift = '0;
          dut_shift_count = 0;
          if (dut_ir == IR_READ_INC) dut_addr++;
        end
        SH_DR: begin
          dut_dr_shift = {dut_in, dut_dr_shift[31:1]};
          if (dut_shift_count < 63) dut_shift_count++;
        end
        default: ;
      endcase
      rising_edges++;
      arc_state = dut_state;
      arc_tms   = tms_bit;
      if (release_edge || trst_release_edge) first_cycle_edges++;
      if (!tms_bit) tms_run_from_shift_dr = 0;
      else if (dut_state == SH_DR) tms_run_from_shift_dr = 1;
      dut_state = next_state(dut_state, tms_bit);
      if (dut_state == TLR) begin
        if (tms_run_from_shift_dr && arc_state == SEL_IR) shift_dr_resets++;
        tms_run_from_shift_dr = 0;
        dut_ir = IR_IDCODE;
      end
    end
    return chain_tdo;
  endfunction

  // falling TCK: updates, then new TDO of the other devices
  function void falling_edge();
    int total = devices_before + devices_after;
    if (chain_state == TLR) for (int d = 0; d < total; d++) device_ir_shift[d] = IR_BYPASS;
    for (int d = 0; d < total; d++) begin
      if (chain_state == SH_IR) device_tdo[d] = device_ir_shift[d][0];
      else if (chain_state == SH_DR) device_tdo[d] = device_bypass[d];
    end
    if (!trst_n || !block_rst_n) return;
    if (dut_state == UPD_IR && dut_shift_count >= 4) begin
      dut_ir = dut_ir_shift;
      ir_committed = dut_ir_shift;
      ir_commits++;
    end
    if (dut_state == UPD_DR) begin
      int length = dr_length(dut_ir);
      bit [31:0] value = dut_dr_shift >> (32 - length);
      if (dut_shift_count >= length) begin
        case (dut_ir)
          IR_ADDRESS: dut_addr = value[15:0];
          IR_WRITE, IR_WRITE_INC: begin
            write_t entry;
            entry.addr = int'(dut_addr);
            entry.data = value;
            // the pins carry this falling edge from the next cycle on
            entry.at_cycle = block_cycle + 1;
            writes.push_back(entry);
            if (total > 0) chain_writes++;
            if (dut_ir == IR_WRITE_INC) dut_addr++;
          end
          default: ;
        endcase
      end
    end
  endfunction

  task wait_cycles(int cycles);
    repeat (cycles) @(tick);
  endtask

  task set_pins(bit tms_bit, bit tdi_bit);
    @(tick);
    tms = tms_bit;
    chain_tdi = tdi_bit;
    tdi = dut_tdi();
  endtask

  // one TCK period, TCK low on entry and exit
  task clock_bit(bit tms_bit, bit tdi_bit, output bit tdo_bit, input int low_cycles = -1);
    int low = (low_cycles < 0) ? half_period : low_cycles;
    if (low > 0) begin
      tms = tms_bit;
      chain_tdi = tdi_bit;
      tdi = dut_tdi();
      wait_cycles(low - 1);
    end
    @(tick);
    tdo_bit = rising_edge(tms_bit);
    tck = 1'b1;
    wait_cycles(half_period - 1);
    @(tick);
    tck = 1'b0;
    falling_edge();
    tdi = dut_tdi();
  endtask

  task tms_sequence(bit tms_bits[$]);
    bit tdo_bit;
    foreach (tms_bits[i]) clock_bit(tms_bits[i], 1'b0, tdo_bit);
  endtask

  // five TMS high then Run-Test/Idle
  task reset_tms();
    tms_sequence('{1, 1, 1, 1, 1, 0});
  endtask

  // TAP reset pin released in the same cycle as a rising TCK with TMS low
  task trst_then_edge(int cycles = 20);
    bit tdo_bit;
    @(tick);
    trst_n = 1'b0;
    tms = 1'b0;
    dut_reset();
    wait_cycles(cycles);
    @(tick);
    trst_n = 1'b1;
    trst_release_edge = 1;
    tdo_bit = rising_edge(1'b0);
    trst_release_edge = 0;
    tck = 1'b1;
    wait_cycles(half_period - 1);
    @(tick);
    tck = 1'b0;
    falling_edge();
  endtask

  task reset_trst(int cycles = 20);
    @(tick);
    trst_n = 1'b0;
    dut_reset();
    wait_cycles(cycles);
    @(tick);
    trst_n = 1'b1;
  endtask

  // shift in a shift state; the last bit leaves with TMS high; optional pause excursion
  task shift(bit bits_in[$], output bit bits_out[$], input int pause_after = -1);
    bit tdo_bit;
    bits_out.delete();
    foreach (bits_in[i]) begin
      bit last = (i == bits_in.size() - 1);
      bit excursion = (i == pause_after) && !last;
      clock_bit(last || excursion, bits_in[i], tdo_bit);
      bits_out.push_back(tdo_bit);
      if (excursion) tms_sequence('{0, 0, 1, 0});
    end
  endtask

  // Run-Test/Idle from any stable state
  task goto_idle();
    if (dut_state == RTI && chain_state == RTI) return;
    if (dut_state == TLR && chain_state == TLR) tms_sequence('{0});
    else tms_sequence('{1, 1, 1, 1, 1, 0});
  endtask

  // instruction scan from Run-Test/Idle back to Run-Test/Idle
  task scan_ir(bit [3:0] instruction, output bit [3:0] captured, input int pause_after = -1);
    bit bits_in [$];
    bit bits_out[$];
    goto_idle();
    tms_sequence('{1, 1, 0, 0});
    for (int i = 0; i < 4 * devices_after; i++) bits_in.push_back(1'b1);
    for (int i = 0; i < 4; i++) bits_in.push_back(instruction[i]);
    for (int i = 0; i < 4 * devices_before; i++) bits_in.push_back(1'b1);
    shift(bits_in, bits_out, pause_after);
    for (int i = 0; i < 4; i++) captured[i] = bits_out[4*devices_after+i];
    tms_sequence('{1, 0});
  endtask

  // data scan of length bits from Run-Test/Idle back to Run-Test/Idle
  task scan_dr(int length, bit [31:0] data_in, output bit [31:0] data_out,
               input int pause_after = -1);
    bit bits_in [$];
    bit bits_out[$];
    goto_idle();
    tms_sequence('{1, 0, 0});
    for (int i = 0; i < devices_after; i++) bits_in.push_back(1'b0);
    for (int i = 0; i < length; i++) bits_in.push_back(data_in[i]);
    for (int i = 0; i < devices_before; i++) bits_in.push_back(1'b0);
    shift(bits_in, bits_out, pause_after);
    data_out = '0;
    for (int i = 0; i < length; i++) data_out[i] = bits_out[devices_after+i];
    tms_sequence('{1, 0});
  endtask

  task reg_write(int addr, bit [31:0] data, bit increment = 0);
    bit [ 3:0] captured;
    bit [31:0] unused;
    scan_ir(IR_ADDRESS, captured);
    scan_dr(16, addr, unused);
    scan_ir(increment ? IR_WRITE_INC : IR_WRITE, captured);
    scan_dr(32, data, unused);
  endtask

  task reg_read(int addr, output bit [31:0] data);
    bit [ 3:0] captured;
    bit [31:0] unused;
    scan_ir(IR_ADDRESS, captured);
    scan_dr(16, addr, unused);
    scan_ir(IR_READ, captured);
    scan_dr(32, '0, data);
    note_read(addr, data);
  endtask

  function void note_read(int addr, bit [31:0] data);
    reads++;
    last_read_addr = addr;
    last_read_data = data;
  endfunction

  // consecutive words through WRITE_INC, one instruction scan
  task reg_write_block(int addr, bit [31:0] data[$]);
    bit [ 3:0] captured;
    bit [31:0] unused;
    scan_ir(IR_ADDRESS, captured);
    scan_dr(16, addr, unused);
    scan_ir(IR_WRITE_INC, captured);
    foreach (data[i]) scan_dr(32, data[i], unused);
  endtask

  // consecutive words through READ_INC, one instruction scan
  task reg_read_block(int addr, int count, output bit [31:0] data[$]);
    bit [ 3:0] captured;
    bit [31:0] word;
    scan_ir(IR_ADDRESS, captured);
    scan_dr(16, addr, word);
    scan_ir(IR_READ_INC, captured);
    data.delete();
    for (int i = 0; i < count; i++) begin
      scan_dr(32, '0, word);
      data.push_back(word);
      note_read(addr + i, word);
    end
  endtask

  task read_idcode(output bit [31:0] idcode);
    bit [3:0] captured;
    reset_tms();
    scan_dr(32, '0, idcode);
  endtask

  // every arc of the state machine, from and back to Test-Logic-Reset
  task walk_all_arcs();
    bit tdo_bit;
    bit path[$] = '{
        1,
        0,
        0,
        1,
        0,
        0,
        0,
        1,
        0,
        0,
        1,
        0,
        1,
        1,
        0,
        1,
        0,
        1,
        0,
        1,
        1,
        1,
        1,
        0,
        0,
        0,
        1,
        0,
        0,
        1,
        0,
        1,
        1,
        0,
        1,
        1,
        0,
        1,
        0,
        1,
        1,
        1,
        1,
        1
    };
    reset_tms();
    tms_sequence('{1, 1, 1});
    foreach (path[i]) clock_bit(path[i], 1'($urandom_range(1, 0)), tdo_bit);
    if (dut_state != TLR) begin
      errors++;
      $display("ERROR jtag: arc walk ended in %s", dut_state.name());
    end
  endtask

endclass

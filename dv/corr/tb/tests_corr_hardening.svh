// triplicated timing, status and TAP state
localparam int POINT_STATE = 20;
localparam int POINT_ACCEPT = 25;
localparam int POINT_EVENTS = 30;
localparam int POINT_SEEN = 35;
localparam int POINT_BX0_FLAG = 36;
localparam int POINT_SYNC_FLAG = 37;
localparam int POINT_SYNC_PENDING = 38;
localparam int POINT_FORMAT_FLAG = 39;
localparam int POINT_FORMAT_PENDING = 40;
localparam int POINT_UPSET_FLAG = 41;
localparam int POINT_TAP_STATE = 42;
localparam int POINT_TAP_IR = 43;
localparam int POINT_TAP_COUNT = 44;
localparam int POINT_TAP_ADDRESS = 45;
localparam int POINT_TAP_TCK = 46;

// watched only, for the agreement at the end
localparam int POINT_PHASE = 47;
localparam int POINT_BX_FREE = 48;
localparam int POINT_DATING = 49;
localparam int POINT_BXN = 50;
localparam int POINT_L1A_COUNT = 51;
localparam int POINT_CANDIDATE = 52;
localparam int POINT_TAP_WRITE = 53;

// BX record, BX0 error pulse and BX strobe
localparam int POINT_RECORD = 54;
localparam int POINT_BX0_ERROR = 55;
localparam int POINT_BX_STROBE = 56;
localparam int POINT_FIRST = POINT_STATE;
localparam int POINT_LAST = POINT_BX_STROBE;

localparam int TAP_EXIT1_DR = 5;
localparam int TAP_SYNC_UNIT = 70;

`LIA_TB_FLIP_AGENT(POINT_STATE + 0, dut.u_fast.g_strobe[0].u_strobe.u_state)
`LIA_TB_FLIP_AGENT(POINT_STATE + 1, dut.u_fast.g_strobe[1].u_strobe.u_state)
`LIA_TB_FLIP_AGENT(POINT_STATE + 2, dut.u_fast.g_strobe[2].u_strobe.u_state)
`LIA_TB_FLIP_AGENT(POINT_STATE + 3, dut.u_fast.g_strobe[3].u_strobe.u_state)
`LIA_TB_FLIP_AGENT(POINT_STATE + 4, dut.u_fast.g_strobe[4].u_strobe.u_state)
`LIA_TB_FLIP_AGENT(POINT_ACCEPT + 0, dut.u_fast.g_strobe[0].u_strobe.u_accept)
`LIA_TB_FLIP_AGENT(POINT_ACCEPT + 1, dut.u_fast.g_strobe[1].u_strobe.u_accept)
`LIA_TB_FLIP_AGENT(POINT_ACCEPT + 2, dut.u_fast.g_strobe[2].u_strobe.u_accept)
`LIA_TB_FLIP_AGENT(POINT_ACCEPT + 3, dut.u_fast.g_strobe[3].u_strobe.u_accept)
`LIA_TB_FLIP_AGENT(POINT_ACCEPT + 4, dut.u_fast.g_strobe[4].u_strobe.u_accept)
`LIA_TB_FLIP_AGENT(POINT_EVENTS + 0, dut.u_fast.g_strobe[0].u_strobe.u_events)
`LIA_TB_FLIP_AGENT(POINT_EVENTS + 1, dut.u_fast.g_strobe[1].u_strobe.u_events)
`LIA_TB_FLIP_AGENT(POINT_EVENTS + 2, dut.u_fast.g_strobe[2].u_strobe.u_events)
`LIA_TB_FLIP_AGENT(POINT_EVENTS + 3, dut.u_fast.g_strobe[3].u_strobe.u_events)
`LIA_TB_FLIP_AGENT(POINT_EVENTS + 4, dut.u_fast.g_strobe[4].u_strobe.u_events)
`LIA_TB_FLIP_AGENT(POINT_SEEN, dut.u_fast.u_seen)
`LIA_TB_FLIP_AGENT(POINT_BX0_FLAG, dut.u_fast.u_bx0_error_flag)
`LIA_TB_FLIP_AGENT(POINT_SYNC_FLAG, dut.u_cfg.u_sync_error.u_flag)
`LIA_TB_FLIP_AGENT(POINT_SYNC_PENDING, dut.u_cfg.u_sync_error.u_pending)
`LIA_TB_FLIP_AGENT(POINT_FORMAT_FLAG, dut.u_cfg.u_format_error.u_flag)
`LIA_TB_FLIP_AGENT(POINT_FORMAT_PENDING, dut.u_cfg.u_format_error.u_pending)
`LIA_TB_FLIP_AGENT(POINT_UPSET_FLAG, dut.u_cfg.u_regs.u_write.u_upset.u_flag)
`LIA_TB_FLIP_AGENT(POINT_TAP_STATE, dut.u_cfg.u_access.u_tap.u_state)
`LIA_TB_FLIP_AGENT(POINT_TAP_IR, dut.u_cfg.u_access.u_tap.u_ir)
`LIA_TB_FLIP_AGENT(POINT_TAP_COUNT, dut.u_cfg.u_access.u_tap.u_shift_count)
`LIA_TB_FLIP_AGENT(POINT_TAP_ADDRESS, dut.u_cfg.u_access.u_tap.u_address)
`LIA_TB_FLIP_AGENT(POINT_TAP_TCK, dut.u_cfg.u_access.u_tap.u_tck)
`LIA_TB_FLIP_AGENT(POINT_BX0_ERROR, dut.u_fast.u_bx0_error)
`LIA_TB_FLIP_AGENT(POINT_BX_STROBE, dut.u_fast.u_bx_strobe)

`include "lia_tb_tap_sync.svh"

// The record is wider than a request, so only its low word is flipped and the rest of the copy
// keeps its value. The low word holds every strobe bit and the BX0 error flag.
logic [$bits(lia_common_pkg::bx_rec_t)-1:0] record_flip;

`define LIA_CORR_TB_RECORD_DEPOSIT(path) \
    begin \
      record_flip = path; \
      record_flip[31:0] = force_request_value; \
      force path = record_flip; \
      release path; \
    end

always @(force_requests)
  if (force_request_unit == POINT_RECORD && force_request_action == FORCE_FLIP)
    case (force_request_copy)
      0: `LIA_CORR_TB_RECORD_DEPOSIT(dut.u_fast.u_record.u_copy_a.copy_r)
      1: `LIA_CORR_TB_RECORD_DEPOSIT(dut.u_fast.u_record.u_copy_b.copy_r)
      default: `LIA_CORR_TB_RECORD_DEPOSIT(dut.u_fast.u_record.u_copy_c.copy_r)
    endcase

`define LIA_CORR_TB_POINT(path) \
    begin \
      copies[0] = 32'(path.u_copy_a.copy_r); \
      copies[1] = 32'(path.u_copy_b.copy_r); \
      copies[2] = 32'(path.u_copy_c.copy_r); \
      width = $bits(path.u_copy_a.copy_r); \
    end

function automatic void point_copies(int point, output logic [31:0] copies[3], output int width);
  copies = '{default: '0};
  width  = 1;
  case (point)
    POINT_STATE + 0: `LIA_CORR_TB_POINT(dut.u_fast.g_strobe[0].u_strobe.u_state)
    POINT_STATE + 1: `LIA_CORR_TB_POINT(dut.u_fast.g_strobe[1].u_strobe.u_state)
    POINT_STATE + 2: `LIA_CORR_TB_POINT(dut.u_fast.g_strobe[2].u_strobe.u_state)
    POINT_STATE + 3: `LIA_CORR_TB_POINT(dut.u_fast.g_strobe[3].u_strobe.u_state)
    POINT_STATE + 4: `LIA_CORR_TB_POINT(dut.u_fast.g_strobe[4].u_strobe.u_state)
    POINT_ACCEPT + 0: `LIA_CORR_TB_POINT(dut.u_fast.g_strobe[0].u_strobe.u_accept)
    POINT_ACCEPT + 1: `LIA_CORR_TB_POINT(dut.u_fast.g_strobe[1].u_strobe.u_accept)
    POINT_ACCEPT + 2: `LIA_CORR_TB_POINT(dut.u_fast.g_strobe[2].u_strobe.u_accept)
    POINT_ACCEPT + 3: `LIA_CORR_TB_POINT(dut.u_fast.g_strobe[3].u_strobe.u_accept)
    POINT_ACCEPT + 4: `LIA_CORR_TB_POINT(dut.u_fast.g_strobe[4].u_strobe.u_accept)
    POINT_EVENTS + 0: `LIA_CORR_TB_POINT(dut.u_fast.g_strobe[0].u_strobe.u_events)
    POINT_EVENTS + 1: `LIA_CORR_TB_POINT(dut.u_fast.g_strobe[1].u_strobe.u_events)
    POINT_EVENTS + 2: `LIA_CORR_TB_POINT(dut.u_fast.g_strobe[2].u_strobe.u_events)
    POINT_EVENTS + 3: `LIA_CORR_TB_POINT(dut.u_fast.g_strobe[3].u_strobe.u_events)
    POINT_EVENTS + 4: `LIA_CORR_TB_POINT(dut.u_fast.g_strobe[4].u_strobe.u_events)
    POINT_SEEN: `LIA_CORR_TB_POINT(dut.u_fast.u_seen)
    POINT_BX0_FLAG: `LIA_CORR_TB_POINT(dut.u_fast.u_bx0_error_flag)
    POINT_SYNC_FLAG: `LIA_CORR_TB_POINT(dut.u_cfg.u_sync_error.u_flag)
    POINT_SYNC_PENDING: `LIA_CORR_TB_POINT(dut.u_cfg.u_sync_error.u_pending)
    POINT_FORMAT_FLAG: `LIA_CORR_TB_POINT(dut.u_cfg.u_format_error.u_flag)
    POINT_FORMAT_PENDING: `LIA_CORR_TB_POINT(dut.u_cfg.u_format_error.u_pending)
    POINT_UPSET_FLAG: `LIA_CORR_TB_POINT(dut.u_cfg.u_regs.u_write.u_upset.u_flag)
    POINT_TAP_STATE: `LIA_CORR_TB_POINT(dut.u_cfg.u_access.u_tap.u_state)
    POINT_TAP_IR: `LIA_CORR_TB_POINT(dut.u_cfg.u_access.u_tap.u_ir)
    POINT_TAP_COUNT: `LIA_CORR_TB_POINT(dut.u_cfg.u_access.u_tap.u_shift_count)
    POINT_TAP_ADDRESS: `LIA_CORR_TB_POINT(dut.u_cfg.u_access.u_tap.u_address)
    POINT_TAP_TCK: `LIA_CORR_TB_POINT(dut.u_cfg.u_access.u_tap.u_tck)
    POINT_PHASE: `LIA_CORR_TB_POINT(dut.u_fast.u_phase)
    POINT_BX_FREE: `LIA_CORR_TB_POINT(dut.u_fast.u_bx_free)
    POINT_DATING: `LIA_CORR_TB_POINT(dut.u_fast.u_dating)
    POINT_BXN: `LIA_CORR_TB_POINT(dut.u_fast.u_bxn)
    POINT_L1A_COUNT: `LIA_CORR_TB_POINT(dut.u_fast.u_l1a_count)
    POINT_CANDIDATE: `LIA_CORR_TB_POINT(dut.u_fast.u_cand)
    POINT_TAP_WRITE: `LIA_CORR_TB_POINT(dut.u_cfg.u_access.u_tap.u_wr_req)
    POINT_RECORD: begin
      copies[0] = dut.u_fast.u_record.u_copy_a.copy_r[31:0];
      copies[1] = dut.u_fast.u_record.u_copy_b.copy_r[31:0];
      copies[2] = dut.u_fast.u_record.u_copy_c.copy_r[31:0];
      width = 32;
    end
    POINT_BX0_ERROR: `LIA_CORR_TB_POINT(dut.u_fast.u_bx0_error)
    POINT_BX_STROBE: `LIA_CORR_TB_POINT(dut.u_fast.u_bx_strobe)
    default: ;
  endcase
endfunction

function automatic string point_name(int point);
  string strobe_names[NUM_STROBES] = '{"BX0", "BC reset", "L1A", "resync", "test pulse"};
  if (point >= POINT_STATE && point < POINT_STATE + NUM_STROBES)
    return $sformatf("%s filter state", strobe_names[point-POINT_STATE]);
  if (point >= POINT_ACCEPT && point < POINT_ACCEPT + NUM_STROBES)
    return $sformatf("%s accept", strobe_names[point-POINT_ACCEPT]);
  if (point >= POINT_EVENTS && point < POINT_EVENTS + NUM_STROBES)
    return $sformatf("%s glitch and too-wide pulses", strobe_names[point-POINT_EVENTS]);
  case (point)
    POINT_SEEN: return "strobes seen";
    POINT_BX0_FLAG: return "BX0 error flag";
    POINT_SYNC_FLAG: return "sync error flag";
    POINT_SYNC_PENDING: return "sync error requests";
    POINT_FORMAT_FLAG: return "format error flag";
    POINT_FORMAT_PENDING: return "format error requests";
    POINT_UPSET_FLAG: return "upset flag";
    POINT_TAP_STATE: return "TAP state";
    POINT_TAP_IR: return "TAP instruction";
    POINT_TAP_COUNT: return "TAP shift count";
    POINT_TAP_ADDRESS: return "TAP address";
    POINT_TAP_TCK: return "TAP clock level";
    POINT_PHASE: return "phase counter";
    POINT_BX_FREE: return "free BX counter";
    POINT_DATING: return "dating register";
    POINT_BXN: return "BX counter";
    POINT_L1A_COUNT: return "L1A counter";
    POINT_CANDIDATE: return "resync candidate";
    POINT_TAP_WRITE: return "TAP write request";
    POINT_RECORD: return "BX record";
    POINT_BX0_ERROR: return "BX0 error pulse";
    POINT_BX_STROBE: return "BX strobe";
    default: return $sformatf("point %0d", point);
  endcase
endfunction

function automatic bit point_agree(int point);
  logic [31:0] copies[3];
  int width;
  point_copies(point, copies, width);
  return copies[0] === copies[1] && copies[1] === copies[2];
endfunction

// every triplicated state of the fast control, the flags and the TAP
task automatic check_points_agree(string label);
  for (int point = POINT_FIRST; point <= POINT_LAST; point++)
    check(point_agree(point), $sformatf("%s: copies of the %s differ", label, point_name(point)));
endtask

// flips planned by the tests and made one at a time
localparam int FLIP_BIT = 0;
localparam int FLIP_VALUE = 1;
localparam int FLIP_RAISE = 2;
localparam int FLIP_DROP = 3;
localparam int FLIP_KINDS = 4;

typedef struct {
  int point;
  int copy;
  int kind;
  logic [31:0] value;
  longint first;
  longint last;
} flip_t;

flip_t flip_plan[$];
bit flip_serving = 0;
int flip_count[int];
int flips_made = 0;
int flips_missed = 0;

// A raise waits until every copy is zero and a drop until every copy is one, up to cycle last.
function automatic void plan_flip(int point, int kind, logic [31:0] value, longint first,
                                  longint last = -1, int copy = -1);
  flip_t f;
  f.point = point;
  f.copy  = (copy < 0) ? $urandom_range(2, 0) : copy;
  f.kind  = kind;
  f.value = value;
  f.first = first;
  f.last  = (last < first) ? first : last;
  flip_plan.push_back(f);
endfunction

function automatic int flips_of(int point, int kind);
  int key = point * FLIP_KINDS + kind;
  return flip_count.exists(key) ? flip_count[key] : 0;
endfunction

// The only process that asks for flips, so that no two requests meet in one time step. A raise or
// drop that is ready goes first, because its cycle may not come again. Each flip is checked a cycle
// later, when the three copies must agree again.
task automatic flip_server();
  int checking = -1;
  longint flipped_at = -1;
  longint last_flip = -8;
  while (flip_serving || flip_plan.size() > 0 || checking >= 0) begin
    int chosen = -1;
    logic [31:0] chosen_value;
    @(negedge clk);
    if (checking >= 0) begin
      check(point_agree(checking), $sformatf(
            "%s copies differ a cycle after the flip in cycle %0d", point_name(checking), flipped_at
            ));
      checking = -1;
    end
    if (rst_n !== 1'b1 || cycle < 0 || cycle < last_flip + 2) continue;

    // expired waits
    for (int i = flip_plan.size() - 1; i >= 0; i--)
    if (flip_plan[i].kind >= FLIP_RAISE && flip_plan[i].last < cycle) begin
      flips_missed++;
      flip_plan.delete(i);
    end

    foreach (flip_plan[i]) begin
      flip_t f = flip_plan[i];
      logic [31:0] copies[3];
      logic [31:0] value;
      int width;
      bit ready;
      if (f.first > cycle) continue;
      point_copies(f.point, copies, width);
      case (f.kind)
        FLIP_BIT: begin
          value = copies[f.copy];
          value[int'(f.value%32'(width))] = !value[int'(f.value%32'(width))];
          ready = 1;
        end
        FLIP_VALUE: begin
          value = f.value;
          ready = 1;
        end
        FLIP_RAISE: begin
          value = f.value;
          ready = copies[0] == 0 && copies[1] == 0 && copies[2] == 0;
        end
        default: begin
          value = '0;
          ready = copies[0] != 0 && copies[0] == copies[1] && copies[1] == copies[2];
        end
      endcase
      if (ready && (chosen < 0 || (f.kind >= FLIP_RAISE && flip_plan[chosen].kind < FLIP_RAISE)))
      begin
        chosen = i;
        chosen_value = value;
      end
    end
    if (chosen < 0) continue;

    begin
      flip_t f = flip_plan[chosen];
      `LIA_TB_FORCE_REQUEST(f.point, f.copy, FORCE_FLIP, chosen_value)
      flip_count[f.point*FLIP_KINDS+f.kind] = flips_of(f.point, f.kind) + 1;
      flips_made++;
      flip_plan.delete(chosen);
      checking = f.point;
      flipped_at = cycle;
      last_flip = cycle;
    end
  end
endtask

task automatic flips_settle();
  while (flip_plan.size() > 0) @(negedge clk);
  repeat (3) @(negedge clk);
endtask

// clean traffic two BX ahead, so that every BXN field is taken from a BX the model has passed;
// errors are sent when asked for
localparam int SEND_CAPTURE_ERROR = 0;
localparam int SEND_BXN_ERROR = 1;
localparam int SEND_MALFORMED = 2;

typedef struct {
  int kind;
  int input_index;
} send_error_t;

bit checked_running = 0;
send_error_t send_errors[$];
int errors_sent[3];

function automatic void send_segment(int n, longint b, int bxn);
  if (n == INPUT_ALCT) void'(source.add_alct(b, source.random_alct(bxn)));
  else void'(source.add_clct(b, source.random_clct(bxn)));
endfunction

// an error segment in the first free slot, or in slot 1 of a full word
function automatic void place_segment(int n, longint b, bit [19:0] segment);
  int slot = source.free_slot(n, b);
  if (slot < 0) slot = 1;
  if (n == INPUT_ALCT) source.set_alct(b, slot, segment[15:0]);
  else source.set_clct(b, slot, segment);
endfunction

function automatic void send_error(send_error_t e, longint b);
  int n = e.input_index;
  int bxn = segment_bxn(n, b);
  case (e.kind)
    SEND_CAPTURE_ERROR: begin
      place_segment(n, b, (n == INPUT_ALCT) ? 20'(source.random_alct(bxn)) : source.random_clct(bxn));
      if (source.word_of(n, b) == source.word_of(n, b - 1)) send_segment(n, b, bxn);
      source.move_transition(n, b, 8 * (b + 1) + sample_phase(n));
    end
    SEND_BXN_ERROR: begin
      bxn = (bxn + $urandom_range(31, 1)) % 32;
      place_segment(n, b, (n == INPUT_ALCT) ? 20'(source.random_alct(bxn)) : source.random_clct(bxn));
    end
    default:
    place_segment(n, b, (n == INPUT_ALCT) ? 20'(source.malformed_alct(bxn)) :
                  source.malformed_clct(bxn));
  endcase
  errors_sent[e.kind]++;
endfunction

task automatic checked_traffic();
  while (checked_running) begin
    longint b = current_bx() + 2;
    int pick = $urandom_range(99, 0);
    if (pick < 40) begin
      send_segment(INPUT_ALCT, b, segment_bxn(INPUT_ALCT, b));
      send_segment(INPUT_CLCT, b, segment_bxn(INPUT_CLCT, b));
      if (pick < 10) send_segment(INPUT_ALCT, b, segment_bxn(INPUT_ALCT, b));
      if (pick < 5) send_segment(INPUT_CLCT, b, segment_bxn(INPUT_CLCT, b));
    end else if (pick < 50) send_segment(INPUT_ALCT, b, segment_bxn(INPUT_ALCT, b));
    else if (pick < 60) send_segment(INPUT_CLCT, b, segment_bxn(INPUT_CLCT, b));
    if (send_errors.size() > 0) send_error(send_errors.pop_front(), b);
    wait_bx(1);
  end
endtask

// Sender phase 4 and sample phases 0 to 3, so every word is stable and taken in the next BX. The
// expected BXN difference of 6 or more reaches back to a BX whose counter the model already has.
int orbit_length;
int orbit_offset;
int strobe_min;
int strobe_max;

task automatic checked_setup();
  source.sender_phase[INPUT_ALCT] = 4;
  source.sender_phase[INPUT_CLCT] = 4;
  set_input(INPUT_ALCT, $urandom_range(3, 0), $urandom_range(3, 0), 1, 1, $urandom_range(40, 6));
  set_input(INPUT_CLCT, $urandom_range(3, 0), $urandom_range(3, 0), 1, 1, $urandom_range(40, 6));
  set_match($urandom_range(3, 0), $urandom_range(1, 0), $urandom_range(1, 0));
  orbit_length = $urandom_range(80, 40);
  orbit_offset = $urandom_range(orbit_length - 1, 0);
  write_reg(REG_ORBIT, {4'h0, 12'(orbit_offset), 4'h0, 12'(orbit_length)});
  strobe_min = $urandom_range(3, 2);
  strobe_max = strobe_min + $urandom_range(4, 2);
  write_reg(REG_FAST_CTRL, {23'h0, 1'b0, 4'(strobe_max), 4'(strobe_min)});
endtask

task automatic checked_start();
  checked_running = 1;
  flip_serving = 1;
  fork
    checked_traffic();
    flip_server();
  join_none
endtask

task automatic checked_stop();
  checked_running = 0;
  flip_serving = 0;
  flips_settle();
  wait_bx(40);
endtask

// strobe shapes
localparam int SHAPE_NOMINAL = 0;
localparam int SHAPE_GLITCH = 1;
localparam int SHAPE_TOO_WIDE = 2;

function automatic bit has_pin(int s);
  return s == STROBE_BX0 || s == STROBE_BC_RESET || s == STROBE_RESYNC;
endfunction

// first BX from lead on whose counter is (or is not) the offset, with no strobe between
function automatic longint bx0_slot(bit right, int lead = 3);
  longint m = current_bx() + lead;
  while ((sb.predicted_bxn(m) == orbit_offset) != right) m++;
  return m;
endfunction

// A pulse of strobe s, a BX0 at the right count unless wrong is set; start and width in pin samples.
task automatic strobe_event(int s, int shape, output longint start, output int width,
                            input bit wrong = 0);
  longint m;
  int phase = $urandom_range(7, 0);
  case (shape)
    SHAPE_GLITCH: width = strobe_min - 1;
    SHAPE_TOO_WIDE: width = strobe_max + 2;
    default: width = strobe_min + 2;
  endcase
  if (s == STROBE_BX0 && shape != SHAPE_GLITCH) m = bx0_slot(!wrong);
  else m = current_bx() + 3;
  start = 8 * m + phase - (strobe_min - 1);
  if (has_pin(s)) strobes.pulse(s, int'(start), width);
endtask

task automatic wait_past(longint sample);
  while (cycle <= sample) @(posedge clk);
endtask

function automatic int random_strobe();
  int pick = $urandom_range(99, 0);
  if (pick < 30) return STROBE_BX0;
  if (pick < 55) return STROBE_BC_RESET;
  if (pick < 70) return STROBE_RESYNC;
  if (pick < 85) return STROBE_L1A;
  return STROBE_TEST_PULSE;
endfunction

function automatic int random_shape();
  int pick = $urandom_range(99, 0);
  if (pick < 70) return SHAPE_NOMINAL;
  if (pick < 85) return SHAPE_GLITCH;
  return SHAPE_TOO_WIDE;
endfunction

// the strobe filters, accepted-strobe pulses and strobes seen, flipped around strobes under traffic
task automatic test_corr_fast_strobe_upsets();
  int events = 70;
  int filtered[NUM_STROBES];
  void'($value$plusargs("EVENTS=%d", events));
  foreach (filtered[s]) filtered[s] = 0;
  checked_setup();
  checked_start();
  wait_bx(20);
  for (int e = 0; e < events; e++) begin
    int s = random_strobe();
    int shape = random_shape();
    longint start;
    int width;
    int other = $urandom_range(NUM_STROBES - 1, 0);
    strobe_event(s, shape, start, width);

    // filter state while the strobe is filtered, and of another strobe at any time
    plan_flip(POINT_STATE + s, FLIP_BIT, $urandom(), start + $urandom_range(width + 12, 0) - 2);
    if ($urandom_range(1, 0)) begin
      plan_flip(POINT_STATE + s, FLIP_BIT, $urandom(), start + $urandom_range(width + 12, 0) - 2);
      filtered[s]++;
    end
    filtered[s]++;
    plan_flip(POINT_STATE + other, FLIP_BIT, $urandom(), start + $urandom_range(40, 0) - 20);

    // accepted strobe taken away in its cycle, or made where none is
    if (has_pin(s) && shape != SHAPE_GLITCH && $urandom_range(99, 0) < 60)
      plan_flip(POINT_ACCEPT + s, FLIP_DROP, '0, start, start + width + 12);
    if ($urandom_range(99, 0) < 30)
      plan_flip(POINT_ACCEPT + other, FLIP_RAISE, 32'h1, start + $urandom_range(40, 0) - 20,
                start + 30);
    if ($urandom_range(99, 0) < 40)
      plan_flip(POINT_SEEN, FLIP_BIT, $urandom_range(NUM_STROBES - 1, 0),
                start + $urandom_range(width + 16, 0));
    if ($urandom_range(99, 0) < 15)
      plan_flip(POINT_EVENTS + other, FLIP_RAISE, $urandom_range(3, 1),
                start + $urandom_range(30, 0), start + 40);
    wait_past(start + width + 24);
    wait_bx($urandom_range(3, 0));
  end
  checked_stop();
  expect_counters();
  check_points_agree("after the strobe upsets");

  // the stimulus must have reached what it aims at
  check(sb.model.fast.bx0_errors == 0, $sformatf(
        "%0d BX0 errors in the model, every BX0 was meant at the right count",
        sb.model.fast.bx0_errors));
  foreach (filtered[s]) begin
    check(flips_of(POINT_STATE + s, FLIP_BIT) >= filtered[s], $sformatf(
          "%0d flips of the %s, %0d planned", flips_of(POINT_STATE + s, FLIP_BIT), point_name(
          POINT_STATE + s), filtered[s]));
    if (has_pin(s)) begin
      check(sb.model.fast.accepted[s] >= 3, $sformatf(
            "%0d %s strobes accepted", sb.model.fast.accepted[s], point_name(POINT_STATE + s)));
      check(flips_of(POINT_ACCEPT + s, FLIP_DROP) > 0, $sformatf(
            "no accept of the %s taken away", point_name(POINT_STATE + s)));
    end
  end
  check(flips_of(POINT_SEEN, FLIP_BIT) > 0, "no flip of the strobes seen");
  $display("FIGURE corr_fast_strobe_upsets_flips %0d", flips_made);
  $display("FIGURE corr_fast_strobe_upsets_drops %0d",
           flips_of(POINT_ACCEPT + STROBE_BX0, FLIP_DROP) + flips_of(
           POINT_ACCEPT + STROBE_BC_RESET, FLIP_DROP) + flips_of(
           POINT_ACCEPT + STROBE_RESYNC, FLIP_DROP));
  $display("FIGURE corr_fast_strobe_upsets_missed %0d", flips_missed);
  finish_test(1);
endtask

// the BX0 error flag raised in one copy while clear, then a real BX0 error
task automatic test_corr_fast_bx0_flag_upset();
  bit [31:0] value;
  longint start;
  int width;
  checked_setup();
  checked_start();
  wait_bx(20);

  // raised around strobes that must not set it
  for (int i = 0; i < 12; i++) begin
    int s = (i % 3 == 0) ? STROBE_BX0 : (i % 3 == 1) ? STROBE_RESYNC : STROBE_BC_RESET;
    strobe_event(s, SHAPE_NOMINAL, start, width);
    plan_flip(POINT_BX0_FLAG, FLIP_RAISE, 32'h1, start + $urandom_range(width + 12, 0) - 2,
              start + width + 20);
    wait_past(start + width + 24);
    if (i % 4 == 3) check_status(32'h0, 32'h5, $sformatf("BX0 error flag raised in one copy %0d", i));
  end

  // a real BX0 error
  strobe_event(STROBE_BX0, SHAPE_NOMINAL, start, width, 1);
  wait_past(start + width + 24);
  check_status(32'h5, 32'h5, "BX0 at a wrong count");
  read_reg(REG_CNT_BX0_ERROR, value);
  check(value === 32'd1, $sformatf("CNT_BX0_ERROR %0d after one BX0 at a wrong count", value));

  // dropped in one copy while set, then cleared by a resync and raised again
  for (int i = 0; i < 4; i++)
    plan_flip(POINT_BX0_FLAG, FLIP_DROP, '0, cycle + 20 + 37 * i, cycle + 50 + 37 * i);
  flips_settle();
  check_status(32'h5, 32'h5, "BX0 error flag dropped in one copy");
  strobe_event(STROBE_RESYNC, SHAPE_NOMINAL, start, width);
  wait_past(start + width + 24);
  check_status(32'h0, 32'h5, "after the resync");
  for (int i = 0; i < 4; i++)
    plan_flip(POINT_BX0_FLAG, FLIP_RAISE, 32'h1, cycle + 20 + 29 * i, cycle + 50 + 29 * i);
  flips_settle();
  check_status(32'h0, 32'h5, "BX0 error flag raised in one copy after the resync");

  checked_stop();
  expect_counters();
  check_points_agree("after the BX0 error flag upsets");
  check(sb.model.fast.bx0_errors == 1, $sformatf(
        "%0d BX0 errors in the model, one was meant", sb.model.fast.bx0_errors));
  check(flips_of(POINT_BX0_FLAG, FLIP_RAISE) >= 12, $sformatf(
        "BX0 error flag raised %0d times", flips_of(POINT_BX0_FLAG, FLIP_RAISE)));
  check(flips_of(POINT_BX0_FLAG, FLIP_DROP) >= 4, $sformatf(
        "BX0 error flag dropped %0d times", flips_of(POINT_BX0_FLAG, FLIP_DROP)));
  $display("FIGURE corr_fast_bx0_flag_upset_flips %0d", flips_made);
  finish_test(1);
endtask

// record bits of the strobes and the BX0 error flag, BX0 error pulses and BX strobes in one copy
localparam int RECORD_FLAG_BIT = 0;
localparam int RECORD_RESYNC_BIT = 2;

task automatic fast_output_flips(int rounds);
  for (int round = 0; round < rounds; round++) begin
    longint at = cycle + 8 + $urandom_range(63, 0);
    int pick = $urandom_range(3, 0);
    int bit_index = (pick == 0) ? RECORD_FLAG_BIT : (pick == 1) ? RECORD_RESYNC_BIT
        : $urandom_range(31, 0);
    plan_flip(POINT_RECORD, FLIP_BIT, bit_index, at);
    plan_flip(POINT_BX0_ERROR, FLIP_RAISE, 32'h1, cycle + 8 + $urandom_range(63, 0), at + 64);
    plan_flip(POINT_BX_STROBE, FLIP_BIT, 0, cycle + 8 + $urandom_range(63, 0));
    flips_settle();
  end
endtask

// one record bit flipped in each phase of a BX in turn
task automatic record_phase_flips(int bit_index);
  for (int phase = 0; phase < 8; phase++) begin
    longint at = cycle + 8;
    at += (phase - at % 8 + 8) % 8;
    plan_flip(POINT_RECORD, FLIP_BIT, bit_index, at);
    flips_settle();
  end
endtask

// the BX record, the BX0 error pulse and the BX strobe upset in one copy, with the flags clear
// and set
task automatic test_corr_fast_record_upsets();
  bit [31:0] value;
  longint start;
  int width;
  checked_setup();
  checked_start();
  wait_bx(20);

  fast_output_flips(24);
  record_phase_flips(RECORD_FLAG_BIT);
  check_status(32'h0, 32'h5, "record and pulses flipped in one copy with the flags clear");

  // a real BX0 error
  strobe_event(STROBE_BX0, SHAPE_NOMINAL, start, width, 1);
  wait_past(start + width + 24);
  check_status(32'h5, 32'h5, "BX0 at a wrong count");

  fast_output_flips(24);
  record_phase_flips(RECORD_RESYNC_BIT);
  check_status(32'h5, 32'h5, "record and pulses flipped in one copy with the flags set");
  read_reg(REG_CNT_BX0_ERROR, value);
  check(value === 32'd1, $sformatf("CNT_BX0_ERROR %0d after one BX0 at a wrong count", value));

  checked_stop();
  expect_counters();
  check_points_agree("after the record upsets");
  check(sb.model.fast.bx0_errors == 1, $sformatf(
        "%0d BX0 errors in the model, one was meant", sb.model.fast.bx0_errors));
  check(flips_of(POINT_RECORD, FLIP_BIT) == 64 && flips_of(POINT_BX_STROBE, FLIP_BIT) == 48,
        $sformatf("%0d record flips and %0d BX strobe flips, 64 and 48 planned", flips_of(
        POINT_RECORD, FLIP_BIT), flips_of(POINT_BX_STROBE, FLIP_BIT)));
  check(flips_of(POINT_BX0_ERROR, FLIP_RAISE) >= 40, $sformatf(
        "BX0 error pulse raised %0d times", flips_of(POINT_BX0_ERROR, FLIP_RAISE)));
  $display("FIGURE corr_fast_record_upsets_flips %0d", flips_made);
  finish_test(1);
endtask

// every flag and request copy raised or dropped at random cycles of the next 40 BX
localparam bit [1:0] REQUEST_SET = 2'b01;
localparam bit [1:0] REQUEST_CLEAR = 2'b10;

task automatic flag_flips(bit set_now, string label);
  int points[4] = '{POINT_SYNC_FLAG, POINT_FORMAT_FLAG, POINT_SYNC_PENDING, POINT_FORMAT_PENDING};
  for (int round = 0; round < 4; round++)
  foreach (points[i]) begin
    bit pending = points[i] == POINT_SYNC_PENDING || points[i] == POINT_FORMAT_PENDING;
    longint at = cycle + 8 + $urandom_range(319, 0);
    if (pending) plan_flip(points[i], FLIP_VALUE, set_now ? REQUEST_CLEAR : REQUEST_SET, at);
    else if (set_now) plan_flip(points[i], FLIP_DROP, '0, at, at + 64);
    else plan_flip(points[i], FLIP_RAISE, 32'h1, at, at + 64);
  end
  flips_settle();
  wait_bx(4);
  check_status(set_now ? 32'hC : 32'h0, 32'hC, label);
endtask

task automatic send_and_wait(int kind, int n);
  send_errors.push_back('{kind: kind, input_index: n});
  wait_bx(8);
endtask

// the sync and format error flags and their requests flipped under traffic, then real errors
task automatic test_corr_flag_upsets();
  checked_setup();
  checked_start();
  wait_bx(20);
  flag_flips(0, "flags raised and set requests made in one copy");
  flag_flips(0, "flags raised and set requests made in one copy, again");

  // a capture error and a malformed segment set the flags, a clear clears them
  send_and_wait(SEND_CAPTURE_ERROR, $urandom_range(1, 0));
  check_status(32'h4, 32'hC, "after a capture error");
  send_and_wait(SEND_MALFORMED, $urandom_range(1, 0));
  check_status(32'hC, 32'hC, "after a malformed segment");
  flag_flips(1, "flags dropped and clear requests made in one copy");
  write_reg(REG_COMMAND, 32'h1 << COMMAND_BIT_CLEAR_SYNC_ERROR | 32'h1 << COMMAND_BIT_CLEAR_FORMAT_ERROR);
  check_status(32'h0, 32'hC, "after the clear");
  flag_flips(0, "flags raised and set requests made in one copy after the clear");

  // a BXN mismatch sets the sync flag alone, and each clear acts on its own flag
  send_and_wait(SEND_BXN_ERROR, $urandom_range(1, 0));
  check_status(32'h4, 32'hC, "after a BXN mismatch");
  send_and_wait(SEND_MALFORMED, $urandom_range(1, 0));
  write_reg(REG_COMMAND, 32'h1 << COMMAND_BIT_CLEAR_FORMAT_ERROR);
  check_status(32'h4, 32'hC, "after the clear of the format error flag");
  write_reg(REG_COMMAND, 32'h1 << COMMAND_BIT_CLEAR_SYNC_ERROR);
  check_status(32'h0, 32'hC, "after the clear of the sync error flag");

  checked_stop();
  expect_counters();
  check_points_agree("after the flag upsets");
  foreach (errors_sent[k]) check(errors_sent[k] > 0, $sformatf("no error of kind %0d sent", k));
  check(sb.model.count_capture_error[0] + sb.model.count_capture_error[1] == 1, $sformatf(
        "%0d capture errors in the model, one was sent",
        sb.model.count_capture_error[0] + sb.model.count_capture_error[1]));
  check(flips_of(POINT_SYNC_FLAG, FLIP_RAISE) >= 8 && flips_of(POINT_FORMAT_FLAG, FLIP_RAISE) >= 8 &&
        flips_of(POINT_SYNC_FLAG, FLIP_DROP) >= 2 && flips_of(POINT_FORMAT_FLAG, FLIP_DROP) >= 2,
        "flag flips missed");
  $display("FIGURE corr_flag_upsets_flips %0d", flips_made);
  finish_test(1);
endtask

// the configuration upset flag raised in one copy, then a real configuration upset
task automatic test_corr_upset_flag_copy();
  bit [31:0] value;
  int at;
  checked_setup();
  write_reg(REG_SCRATCH, $urandom());
  checked_start();
  wait_bx(20);
  for (int i = 0; i < 8; i++) begin
    longint at = cycle + 8 + $urandom_range(79, 0) + 90 * i;
    plan_flip(POINT_UPSET_FLAG, FLIP_RAISE, 32'h1, at, at + 40);
  end
  flips_settle();
  check_status(32'h0, 32'h2, "upset flag raised in one copy");
  read_reg(REG_CNT_UPSET, value);
  check(value === 32'h0, $sformatf("CNT_UPSET %0d after the upset flag alone was flipped", value));

  // a configuration register upset in one copy sets and counts
  upsets_flip(UPSET_SCRATCH, $urandom_range(2, 0), $urandom_range(31, 0), at);
  sb.upsets(1);
  wait_bx(2);
  check_status(32'h2, 32'h2, "after a configuration upset");
  read_reg(REG_CNT_UPSET, value);
  check(value === 32'h1, $sformatf("CNT_UPSET %0d after one configuration upset", value));

  // dropped in one copy while set, raised again after the clear
  for (int i = 0; i < 4; i++)
    plan_flip(POINT_UPSET_FLAG, FLIP_DROP, '0, cycle + 20 + 37 * i, cycle + 50 + 37 * i);
  flips_settle();
  check_status(32'h2, 32'h2, "upset flag dropped in one copy");
  write_reg(REG_COMMAND, 32'h1 << COMMAND_BIT_CLEAR_UPSET);
  check_status(32'h0, 32'h2, "after the clear");
  for (int i = 0; i < 4; i++)
    plan_flip(POINT_UPSET_FLAG, FLIP_RAISE, 32'h1, cycle + 20 + 29 * i, cycle + 50 + 29 * i);
  flips_settle();
  check_status(32'h0, 32'h2, "upset flag raised in one copy after the clear");
  read_reg(REG_CNT_UPSET, value);
  check(value === 32'h1, $sformatf("CNT_UPSET %0d at the end, one upset was made", value));

  checked_stop();
  expect_counters();
  check_points_agree("after the upset flag flips");
  check(flips_of(POINT_UPSET_FLAG, FLIP_RAISE) >= 12 && flips_of(POINT_UPSET_FLAG, FLIP_DROP) >= 4,
        $sformatf("upset flag raised %0d and dropped %0d times", flips_of(
                  POINT_UPSET_FLAG, FLIP_RAISE), flips_of(POINT_UPSET_FLAG, FLIP_DROP)));
  finish_test(1);
endtask

// a new value of an RW register, different from what it holds
localparam int RW_REGS[6] = '{REG_SCRATCH, REG_ALCT_CTRL, REG_CLCT_CTRL, REG_MATCH_CTRL, REG_FAST_CTRL,
                               REG_ORBIT};

function automatic bit is_rw(int addr);
  foreach (RW_REGS[i]) if (RW_REGS[i] == addr) return 1;
  return 0;
endfunction

function automatic bit changes(int addr, bit [31:0] value);
  bit [31:0] mask = map_entry(addr).mask;
  return (value & mask) != (sb.read(addr) & mask);
endfunction

// a legal value that changes the register, and the register next when that is RW
function automatic bit [31:0] fresh_value(int addr, int next = -1);
  bit [31:0] value;
  do begin
    case (addr)
      REG_ALCT_CTRL, REG_CLCT_CTRL:
      value = {
        10'h0, 6'($urandom_range(40, 6)), 6'h0, 1'b1, 1'b1, 4'($urandom_range(3, 0)), 1'b0,
        3'($urandom_range(3, 0))
      };
      REG_MATCH_CTRL: value = {26'h0, 2'($urandom()), 1'b0, 3'($urandom_range(3, 0))};
      REG_FAST_CTRL: value = {23'h0, 1'b0, 4'($urandom_range(8, 5)), 4'($urandom_range(3, 1))};
      REG_ORBIT: value = {4'h0, 12'($urandom_range(99, 0)), 4'h0, 12'($urandom_range(3564, 100))};
      default: value = $urandom();
    endcase
  end while (!changes(addr, value) || (next >= 0 && is_rw(next) && !changes(next, value)));
  return value;
endfunction

// consecutive RW registers through one WRITE_INC scan
task automatic write_increment(int addr, int count);
  bit [31:0] data[$];
  for (int i = 0; i < count; i++)
    data.push_back(fresh_value(addr + i, (i == count - 1) ? addr + count : -1));
  u_jtag.reg_write_block(addr, data);
  foreach (data[i]) note_write(addr + i, data[i]);
endtask

task automatic expect_rw_regs();
  foreach (RW_REGS[i]) expect_reg(RW_REGS[i]);
endtask

// TAP flips while no access runs and during accesses
bit tap_flipping = 0;

task automatic tap_flips();
  int points[5] = '{POINT_TAP_STATE, POINT_TAP_IR, POINT_TAP_COUNT, POINT_TAP_ADDRESS, POINT_TAP_TCK};
  while (tap_flipping) begin
    repeat ($urandom_range(300, 20)) @(posedge clk);
    if (flip_plan.size() == 0)
      plan_flip(points[$urandom_range(4, 0)], FLIP_BIT, $urandom(), cycle + 1);
  end
endtask

task automatic random_access();
  bit [31:0] value;
  int addr = RW_REGS[$urandom_range(5, 0)];
  case ($urandom_range(5, 0))
    0: write_reg(addr, fresh_value(addr));
    1: begin
      write_increment($urandom_range(1, 0) ? REG_ALCT_CTRL : REG_FAST_CTRL, 2);
      wait_bx(2);
    end
    2: expect_reg(addr);
    3: expect_block(REG_ALCT_CTRL, 2);
    4: expect_block($urandom_range(1, 0) ? REG_ID : REG_FAST_CTRL, 2);
    default: begin
      u_jtag.read_idcode(value);
      check(value === SPEC_IDCODE, $sformatf("IDCODE %08x", value));
    end
  endcase
endtask

// the TAP state of one copy moved to Exit1-DR in Run-Test/Idle after WRITE_INC, then flips of the
// state, instruction, shift count, address and TCK level at random cycles
task automatic test_corr_tap_state_upset();
  int starts[8] = '{REG_SCRATCH, REG_ALCT_CTRL, REG_CLCT_CTRL, REG_MATCH_CTRL, REG_FAST_CTRL,
                    REG_ORBIT, REG_ALCT_CTRL, REG_FAST_CTRL};
  int counts[8] = '{1, 1, 1, 1, 1, 1, 2, 2};
  int states[5] = '{8, 4, 15, 3, 0};
  int accesses = 40;
  void'($value$plusargs("ACCESSES=%d", accesses));
  checked_setup();
  checked_start();
  wait_bx(20);

  foreach (starts[i]) begin
    int next = starts[i] + counts[i];
    write_increment(starts[i], counts[i]);
    repeat ($urandom_range(40, 12)) @(posedge clk);
    plan_flip(POINT_TAP_STATE, FLIP_VALUE, TAP_EXIT1_DR, cycle + 1);
    flips_settle();
    repeat ($urandom_range(40, 0)) @(posedge clk);
    expect_rw_regs();
    expect_reg(next);
    if (is_rw(next)) write_reg(next, fresh_value(next));
    else write_reg(REG_SCRATCH, $urandom());
    expect_reg(is_rw(next) ? next : REG_SCRATCH);
  end
  check(flips_of(POINT_TAP_STATE, FLIP_VALUE) == 8, $sformatf(
        "TAP state moved %0d times, 8 planned", flips_of(POINT_TAP_STATE, FLIP_VALUE)));

  // other states of one copy in Run-Test/Idle
  foreach (states[i]) begin
    write_increment(REG_ALCT_CTRL, 1);
    repeat ($urandom_range(40, 12)) @(posedge clk);
    plan_flip(POINT_TAP_STATE, FLIP_VALUE, states[i], cycle + 1);
    flips_settle();
    expect_rw_regs();
  end

  // flips at random cycles between and during accesses
  tap_flipping = 1;
  fork
    tap_flips();
  join_none
  for (int i = 0; i < accesses; i++) random_access();
  tap_flipping = 0;
  flips_settle();
  expect_rw_regs();

  checked_stop();
  expect_counters();
  check_points_agree("after the TAP upsets");
  check(flips_of(POINT_TAP_STATE, FLIP_BIT) > 0 && flips_of(POINT_TAP_IR, FLIP_BIT) > 0 &&
        flips_of(POINT_TAP_COUNT, FLIP_BIT) > 0 && flips_of(POINT_TAP_ADDRESS, FLIP_BIT) > 0 &&
        flips_of(POINT_TAP_TCK, FLIP_BIT) > 0, $sformatf(
        "random TAP flips: state %0d, instruction %0d, count %0d, address %0d, clock level %0d",
        flips_of(POINT_TAP_STATE, FLIP_BIT), flips_of(POINT_TAP_IR, FLIP_BIT), flips_of(
        POINT_TAP_COUNT, FLIP_BIT), flips_of(POINT_TAP_ADDRESS, FLIP_BIT), flips_of(
        POINT_TAP_TCK, FLIP_BIT)));
  $display("FIGURE corr_tap_state_upset_flips %0d", flips_made);
  finish_test(1);
endtask

// TAP synchronizers and instruction shift register

// Two registers and the unused word after them through WRITE_INC, one more word through the same
// instruction, the address it leaves, and the words read back with the one after them.
task automatic sync_corr_round(int round);
  int first = (round % 2 == 0) ? REG_ALCT_CTRL : REG_FAST_CTRL;
  bit [31:0] data[$];
  bit [31:0] unused;
  data.push_back(fresh_value(first));
  data.push_back(fresh_value(first + 1));
  data.push_back($urandom());
  sync_write_inc(first, data);
  note_write(first, data[0]);
  note_write(first + 1, data[1]);
  u_jtag.scan_dr(32, $urandom(), unused);
  sync_expect_address("after four words through WRITE_INC");
  sync_stopped_upsets(4);
  wait_bx(3);
  expect_block(first, 5);
  if (round % 2 == 1) begin
    bit [31:0] idcode;
    u_jtag.read_idcode(idcode);
    check(idcode === SPEC_IDCODE, $sformatf("IDCODE %08x under synchronizer upsets", idcode));
  end
endtask

task automatic test_corr_tap_sync_upset();
  checked_setup();
  checked_start();
  wait_bx(20);
  sync_upsets_on = 1;
  fork
    sync_upsets();
    begin
      for (int round = 0; round < 4; round++) begin
        sync_corr_round(round);
        case (round)
          0: sync_idle_edges(0, 12);
          1: sync_idle_edges(1, 12);
          2: begin
            sync_trst_pulse(0);
            sync_expect_address("after i_trst_n");
            sync_trst_pulse(1);
          end
          default: ;
        endcase
      end
      write_reg(REG_SCRATCH, $urandom());
      expect_reg(REG_SCRATCH);
      sync_upsets_on = 0;
    end
  join
  expect_rw_regs();
  checked_stop();
  expect_counters();
  check_points_agree("after the synchronizer upsets");
  sync_expect_done(100);
  finish_test(1);
endtask

task automatic corr_hardening_test(string name, output bit handled);
  handled = 1;
  case (name)
    "corr_fast_strobe_upsets":
    fork
      test_corr_fast_strobe_upsets();
    join
    "corr_fast_bx0_flag_upset":
    fork
      test_corr_fast_bx0_flag_upset();
    join
    "corr_fast_record_upsets":
    fork
      test_corr_fast_record_upsets();
    join
    "corr_flag_upsets":
    fork
      test_corr_flag_upsets();
    join
    "corr_upset_flag_copy":
    fork
      test_corr_upset_flag_copy();
    join
    "corr_tap_state_upset":
    fork
      test_corr_tap_state_upset();
    join
    "corr_tap_sync_upset":
    fork
      test_corr_tap_sync_upset();
    join
    default: handled = 0;
  endcase
endtask

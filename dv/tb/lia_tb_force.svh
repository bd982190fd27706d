`ifndef LIA_TB_FORCE_SVH
`define LIA_TB_FORCE_SVH

// A test asks for a force, and the agents below make it in the same time step. They never wait,
// because Verilator evaluates the logic behind a signal forced from a waiting process again at
// every scheduling step, which made coverage runs several times slower. The request state is
// declared once in the testbench module, VALUE_W wide enough for its widest forced register.
`define LIA_TB_FORCE_STATE(VALUE_W) \
  localparam int FORCE_FLIP = 0; \
  localparam int FORCE_VOTE = 1; \
  localparam int FORCE_LOAD = 2; \
  localparam int FORCE_RELEASE = 3; \
  localparam int FORCE_DEPOSIT = 4; \
  int force_requests = 0; \
  int force_request_unit; \
  int force_request_copy; \
  int force_request_action; \
  logic [VALUE_W-1:0] force_request_value; \
  logic [VALUE_W-1:0] force_flip_value; \
  logic [VALUE_W-1:0] force_vote_value;

`define LIA_TB_FORCE_REQUEST(unit, copy, action, value) \
    begin \
      force_request_unit = (unit); \
      force_request_copy = (copy); \
      force_request_action = (action); \
      force_request_value = (value); \
      force_requests++; \
    end

// a force released at once leaves the value in the flop until its next clock edge
`define LIA_TB_DEPOSIT(path) \
    begin \
      force_flip_value = force_request_value; \
      force path = force_flip_value[$bits(path)-1:0]; \
      release path; \
    end

// a value deposited in a plain flop
`define LIA_TB_DEPOSIT_AGENT(unit, path) \
    always @(force_requests) \
      if (force_request_unit == (unit) && force_request_action == FORCE_DEPOSIT) \
        `LIA_TB_DEPOSIT(path)

// a value deposited in one copy of a triplicated register
`define LIA_TB_FLIP_AGENT(unit, path) \
    always @(force_requests) \
      if (force_request_unit == (unit) && force_request_action == FORCE_FLIP) \
        case (force_request_copy) \
          0: `LIA_TB_DEPOSIT(path.u_copy_a.copy_r) \
          1: `LIA_TB_DEPOSIT(path.u_copy_b.copy_r) \
          default: `LIA_TB_DEPOSIT(path.u_copy_c.copy_r) \
        endcase

// the voter output or load enable of one copy held until a release request
`define LIA_TB_FORCE_COPY(path) \
    case (force_request_action) \
      FORCE_VOTE: begin \
        force_vote_value = force_request_value; \
        force path.vote = force_vote_value[$bits(path.vote)-1:0]; \
      end \
      FORCE_LOAD: force path.i_load = 1'b1; \
      FORCE_RELEASE: begin \
        release path.vote; \
        release path.i_load; \
      end \
      default: ; \
    endcase

`define LIA_TB_FORCE_AGENT(unit, path) \
    always @(force_requests) \
      if (force_request_unit == (unit)) \
        case (force_request_copy) \
          0: `LIA_TB_FORCE_COPY(path.u_copy_a) \
          1: `LIA_TB_FORCE_COPY(path.u_copy_b) \
          default: `LIA_TB_FORCE_COPY(path.u_copy_c) \
        endcase

`endif

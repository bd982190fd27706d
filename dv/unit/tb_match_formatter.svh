typedef enum int {
  F_IDLE,
  F_SUM,
  F_SUM_WAIT,
  F_LCT_WAIT,
  F_HIT_WAIT,
  F_STALL,
  F_GAP
} formatter_state_e;

formatter_state_e formatter_state;
int formatter_events;
int bins_checked;
int bins_with_hits;
int bins_with_lct;
int formatter_wait;
int formatter_bin;
int formatter_request;
int formatter_hang_reported;
desc_t formatter_desc;
desc_t formatter_released;
bit formatter_released_valid;
lia_ref_event formatter_expected;

// inputs for the next cycle
logic next_event_done;
logic [BIN_ADDR_W-1:0] next_sum_bin;
logic next_lct_rd_req;
logic next_hit_rd_req;
logic [BIN_ADDR_W-1:0] next_rd_bin;

function automatic void formatter_reset();
  formatter_state = F_IDLE;
  formatter_events = 0;
  formatter_hang_reported = -1;
  formatter_released_valid = 1'b0;
  next_event_done = 1'b0;
  next_sum_bin = '0;
  next_lct_rd_req = 1'b0;
  next_hit_rd_req = 1'b0;
  next_rd_bin = '0;
  i_event_done = 1'b0;
  i_lct_rd_req = 1'b0;
  i_hit_rd_req = 1'b0;
endfunction

function automatic void formatter_drive();
  i_event_done = next_event_done;
  i_sum_bin = next_sum_bin;
  i_lct_rd_req = next_lct_rd_req;
  i_hit_rd_req = next_hit_rd_req;
  i_lct_rd_bin = next_rd_bin;
  i_hit_rd_bin = next_rd_bin;
endfunction

function automatic logic [BIN_ADDR_W-1:0] slot_of(int bin);
  return BIN_ADDR_W'((int'(formatter_desc.first_bin) + bin) % BIN_DEPTH);
endfunction

function automatic void check_descriptor(lia_ref_event ev, desc_t desc);
  string seen;
  string expected;
  seen = $sformatf(
      "l1a %0d bxn %0d ovf %b lost %b bx0 %b upset %b N %0d P %0d dump %0d",
      desc.l1a_number,
      desc.bxn,
      desc.overflow,
      desc.lost,
      desc.bx0_error,
      desc.upset,
      desc.window,
      desc.pre_bins,
      desc.dump_mode
  );
  expected = $sformatf(
      "l1a %0d bxn %0d ovf %b lost %b bx0 %b upset %b N %0d P %0d dump %0d",
      ev.l1a_number,
      ev.bxn,
      ev.overflow,
      ev.lost,
      ev.bx0_error,
      ev.upset,
      ev.window,
      ev.pre_bins,
      ev.dump_mode
  );
  if (seen != expected)
    fail($sformatf("event %0d descriptor: seen %s, expected %s", ev.index, seen, expected));
  if (!ev.overflow && int'(desc.first_bin) != ev.first_bin)
    fail($sformatf("event %0d first_bin %0d, expected %0d", ev.index, desc.first_bin, ev.first_bin
         ));
  if (!ev.complete()) fail($sformatf("event %0d descriptor valid before its bins", ev.index));
endfunction

function automatic void formatter_cycle();
  next_event_done = 1'b0;
  next_lct_rd_req = 1'b0;
  next_hit_rd_req = 1'b0;

  // the head descriptor is held until released
  if (formatter_state != F_IDLE && formatter_state != F_GAP) begin
    if (o_desc_valid !== 1'b1 || o_desc !== formatter_desc)
      fail($sformatf("descriptor of event %0d changed before its release", formatter_events));
  end

  case (formatter_state)
    F_IDLE: begin
      if (o_desc_valid === 1'b1) begin
        if (formatter_released_valid && o_desc === formatter_released) begin
          fail("released descriptor still valid");
          formatter_released_valid = 1'b0;
        end else if (formatter_events >= model.info.size()) begin
          fail($sformatf("descriptor without an L1A (l1a %0d)", o_desc.l1a_number));
        end else begin
          formatter_desc = o_desc;
          formatter_expected = model.info[formatter_events];
          check_descriptor(formatter_expected, o_desc);
          formatter_bin = 0;
          formatter_released_valid = 1'b0;
          if (o_desc.overflow || formatter_expected.overflow) begin
            formatter_wait  = $urandom_range(done_delay_max);
            formatter_state = F_STALL;
          end else begin
            formatter_state = F_SUM;
          end
        end
      end else if (formatter_events < model.info.size()) begin
        lia_ref_event ev = model.info[formatter_events];
        if (ev.complete() && bx > ev.ready_bx + 6 && formatter_hang_reported != ev.index) begin
          fail($sformatf(
               "event %0d (L1A BX %0d) ready in BX %0d has no descriptor",
               ev.index,
               ev.l1a_bx,
               ev.ready_bx
               ));
          formatter_hang_reported = ev.index;
        end
      end
    end

    F_SUM: begin
      next_sum_bin = slot_of(formatter_bin);
      formatter_wait = 0;
      formatter_state = F_SUM_WAIT;
    end

    F_SUM_WAIT: begin
      formatter_wait++;
      if (formatter_wait == 2) begin
        bit [6:0] hits_seen = 7'(o_sum.slice_hits);
        bit [6:0] hits_expected = formatter_expected.slice_hits[formatter_bin];
        if (hits_seen !== hits_expected || o_sum.lct_present !== formatter_expected.lct_present[formatter_bin])
          fail($sformatf(
               "event %0d bin %0d summary: slices %b lct %b, expected slices %b lct %b",
               formatter_expected.index,
               formatter_bin,
               hits_seen,
               o_sum.lct_present,
               hits_expected,
               formatter_expected.lct_present[formatter_bin]
               ));
        next_lct_rd_req = 1'b1;
        next_rd_bin = slot_of(formatter_bin);
        formatter_request = t + 1;
        formatter_state = F_LCT_WAIT;
      end
    end

    F_LCT_WAIT: begin
      if (t >= formatter_request && o_lct_rd_valid === 1'b1) begin
        if (32'(o_lct_rd_data) !== formatter_expected.lct[formatter_bin])
          fail($sformatf(
               "event %0d bin %0d LCT word %08h, expected %08h",
               formatter_expected.index,
               formatter_bin,
               o_lct_rd_data,
               formatter_expected.lct[formatter_bin]
               ));
        next_hit_rd_req   = 1'b1;
        formatter_request = t + 1;
        formatter_state   = F_HIT_WAIT;
      end else if (t - formatter_request >= 8) begin
        fail($sformatf("LCT read of bin %0d not answered within 8 cycles", formatter_bin));
        formatter_state = F_STALL;
        formatter_wait  = 0;
      end
    end

    F_HIT_WAIT: begin
      if (t >= formatter_request && o_hit_rd_valid === 1'b1) begin
        bit [NCH-1:0] expected = formatter_expected.hits[formatter_bin][NCH-1:0];
        if (o_hit_rd_data !== expected)
          fail($sformatf(
               "event %0d bin %0d hits differ in %0d channels (first seen %0d)",
               formatter_expected.index,
               formatter_bin,
               $countones(
                   o_hit_rd_data ^ expected
               ),
               first_one(
                   o_hit_rd_data ^ expected
               )
               ));
        bins_checked++;
        if (expected != 0) bins_with_hits++;
        if (formatter_expected.lct_present[formatter_bin]) bins_with_lct++;
        formatter_bin++;
        if (formatter_bin == int'(formatter_desc.window)) begin
          formatter_wait  = $urandom_range(done_delay_max);
          formatter_state = F_STALL;
        end else begin
          formatter_state = F_SUM;
        end
      end else if (t - formatter_request >= 16) begin
        fail($sformatf("hit read of bin %0d not answered within 16 cycles", formatter_bin));
        formatter_state = F_STALL;
        formatter_wait  = 0;
      end
    end

    F_STALL: begin
      if (formatter_wait > 0) formatter_wait--;
      else
      if (forced_release.size() > 0 && forced_release[0] != t + 1) begin
      end else if (!(bx >= hold_from_bx && bx < hold_to_bx)) begin
        if (forced_release.size() > 0) void'(forced_release.pop_front());
        next_event_done = 1'b1;
        model.event_done(t + 1);
        formatter_events++;
        formatter_released = formatter_desc;
        formatter_released_valid = 1'b1;
        formatter_wait = 0;
        formatter_state = F_GAP;
      end
    end

    F_GAP: begin
      formatter_wait++;
      if (formatter_wait >= 2) formatter_state = F_IDLE;
    end

    default: formatter_state = F_IDLE;
  endcase
endfunction

function automatic int first_one(bit [NCH-1:0] vector);
  for (int c = 0; c < NCH; c++) if (vector[c]) return c;
  return -1;
endfunction

// ============================================================================
// bqt_cls_test_counter_races.svh
// Counter reads and clears racing their increments
// ============================================================================

// A frame is decided within 305 cycles of its last beat (the worst-case
// delay), and a clear or read misses only the increments of frames decided
// less than 32 cycles before its access starts
localparam int COUNT_LAG       = 305 + 32;
localparam int COUNT_PORT      = 6;
localparam int COUNT_SERVICE   = 710;
localparam int COUNTERS        = 4;
localparam int COUNT_RX        = 0;
localparam int COUNT_KEPT      = 1;
localparam int COUNT_GREEN     = 2;
localparam int COUNT_GREEN_LOW = 3;

function automatic int count_address(input int counter);
  case (counter)
    COUNT_RX:    return reg_port_count(COUNT_PORT, 0);
    COUNT_KEPT:  return reg_port_count(COUNT_PORT, 1);
    COUNT_GREEN: return reg_svc_count(COUNT_SERVICE, 'h00);
    default:     return reg_svc_count(COUNT_SERVICE, 'h10);
  endcase
endfunction

// What a frame adds to a counter, from the model's decision
function automatic longint count_share(input int counter, input bqt_cls_frame f);
  bit green = f.port == COUNT_PORT && f.reason == CLS_KEPT && f.color == 0 &&
      f.qid / CLASSES == COUNT_SERVICE;
  case (counter)
    COUNT_RX:    return f.port == COUNT_PORT;
    COUNT_KEPT:  return f.port == COUNT_PORT && f.reason == CLS_KEPT;
    COUNT_GREEN: return green;
    default:     return green ? f.length() : 0;
  endcase
endfunction

task automatic test_counter_races();
  int     rounds = 16;
  longint clear_start[COUNTERS];
  longint clear_end[COUNTERS];
  int     raced[COUNTERS];
  string  names[COUNTERS] = '{"RX_FRAMES", "KEPT", "GREEN_FRAMES", "GREEN_BYTES"};
  bit     done;

  void'($value$plusargs("COUNT_ROUNDS=%d", rounds));
  set_profile_mbps(2, 100000.0, 100000.0, 1048576, 1048576);
  set_service(COUNT_SERVICE, 1'b1, TRUST_DEFAULT, 0, 1'b0, 1'b0, 2);
  set_spolicer(COUNT_SERVICE, 2);
  set_cpolicer(CLASSES * COUNT_SERVICE + 2, 2);
  set_port(COUNT_PORT, KEY_PORT, 1'b0, 1'b0, 0, COUNT_SERVICE);
  for (int counter = 0; counter < COUNTERS; counter++) begin
    reg_write(count_address(counter), 0);
    clear_start[counter] = cycle;
    clear_end[counter]   = cycle;
  end
  frame_log.delete();
  frame_logging = 1;

  fork
    begin
      offer_random("ipv4_udp_t0", COUNT_PORT, 1, 60000, longint'(rounds) * 1500, 64 + $urandom_range(64));
      done = 1;
    end
    begin
      repeat (200) @(posedge clk);
      for (int n = 0; n < rounds && !done; n++) begin
        for (int counter = 0; counter < COUNTERS; counter++) begin
          int     data;
          bit     error;
          bit     timed_out;
          longint start = cycle;
          longint least = 0;
          longint most  = 0;
          bit     clear = n % 2 == 1 && (counter == COUNT_RX || counter == COUNT_GREEN);
          apb_access(clear, count_address(counter), 0, data, error, timed_out);
          if (error || timed_out) begin
            tb_error($sformatf("%s %s: pslverr %0b", clear ? "clear of" : "read of", names[counter], error));
            continue;
          end

          // A clear leaves the frames between its window and its end uncertain
          if (clear) begin
            clear_start[counter] = start;
            clear_end[counter]   = cycle;
            continue;
          end
          foreach (frame_log[i]) begin
            bqt_cls_frame f     = frame_log[i];
            longint       share = count_share(counter, f);
            if (f.last_cycle > clear_end[counter] && f.last_cycle < start - COUNT_LAG) least += share;
            if (f.last_cycle >= clear_start[counter] - COUNT_LAG && f.last_cycle <= cycle) most += share;
            if (share != 0 && f.last_cycle >= start - COUNT_LAG && f.last_cycle <= cycle) raced[counter]++;
          end
          if (longint'(unsigned'(data)) < least || longint'(unsigned'(data)) > most) begin
            tb_error($sformatf("%s reads %0d under traffic, expected %0d to %0d", names[counter], data, least,
                               most));
          end
          if (counter == COUNT_GREEN_LOW) begin
            apb_access(1'b0, count_address(counter) + 4, 0, data, error, timed_out);
            if (error || timed_out || data != 0) begin
              tb_error($sformatf("GREEN_BYTES high word reads %08h, pslverr %0b", data, error));
            end
          end
        end
      end
    end
  join
  frame_logging = 0;
  frame_log.delete();
  wait_drain();
  $display("[%0d] frames that may have met a read: RX_FRAMES %0d, KEPT %0d, GREEN_FRAMES %0d, GREEN_BYTES %0d",
           cycle, raced[0], raced[1], raced[2], raced[3]);
  foreach (raced[counter]) begin
    if (raced[counter] == 0) tb_error($sformatf("no frame met a read of %s", names[counter]));
  end

  // Cleared again at rest, so that the model holds every counter exactly
  reg_write(count_address(COUNT_RX), 0);
  reg_write(count_address(COUNT_GREEN), 0);
  check_counters();
endtask

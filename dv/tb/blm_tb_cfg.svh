// Test configuration

class blm_tb_cfg;

  // Seed of every stimulus generator, drawn once as the test starts
  int unsigned seed;

  // Link modes
  rand width_e width[NumDir];
  rand bit reverse[NumDir];
  rand rate_e rate[NumDir];

  // Retimer to far receiver and far turnaround, in cycles
  rand int unsigned far_delay[NumDir];

  // First sequence number of each transmitter
  rand int unsigned start_seq[NumDir];

  // Flits between ordered-set runs
  rand int unsigned os_interval[NumDir];

  // Present a beat in every cycle, the fastest input, instead of spacing beats by the rate
  bit beat_every_cycle[NumDir] = '{0, 0};

  constraint modes_c {
    foreach (width[d]) width[d] inside {WIDTH_X1, WIDTH_X2, WIDTH_X4};
    foreach (rate[d]) rate[d] inside {RATE_8G, RATE_16G, RATE_24G};
  }

  constraint delay_c {
    foreach (far_delay[d]) far_delay[d] inside {[72 : 140]};
  }

  constraint seq_c {
    foreach (start_seq[d]) start_seq[d] < SeqMod;
  }

  constraint os_c {
    foreach (os_interval[d]) os_interval[d] inside {[200 : 1000]};
  }

  // Traffic
  int unsigned new_flits = 200;
  int unsigned density = 100;
  int unsigned fill = 90;
  int unsigned weight_write = 40;
  int unsigned weight_read = 30;
  int unsigned max_len = 16;
  int unsigned long_percent = 10;
  int unsigned credit_step = 24;
  int unsigned initial_credit[3] = '{768, 96, 2048};

  // Program CREDIT_POOL with the far ends' pools before traffic
  bit program_pools = 1;

  // Percentage of transactions with a NOP dword placed ahead of them, and the value of bits 27:16
  // of every credit update, which the monitor ignores
  int unsigned nop_percent = 0;
  int unsigned credit_reserved = 0;

  // Bits of the requester ID that a misaddressed completion flips
  int unsigned requester_flip = 1;

  // Drive random ordered-set and start-of-data flags in cycles with valid low
  bit invalid_noise = 0;

  // Replay timer, in cycles without ACK progress
  int unsigned replay_timer = 1200;

  // Errors per segment in parts per million of flits, and the kinds drawn
  int unsigned error_ppm[NumDir][NumSegments];
  bit kind_enable[ERR_CODEWORD+1] = '{0, 1, 1, 1, 1, 0};

  // Clean flits after each start-of-data marker
  int unsigned guard_flits = 4;

  // Monitor settings at their reset values
  int unsigned reseed_cycles = 2048;
  int unsigned uncorrectable_limit = 8;
  int unsigned nak_timeout = 16384;
  bit seq_en = 1;

  // Stop of a direction inside a flit: the beat it stops before and the cycles it stays stopped
  int unsigned stop_beat[NumDir] = '{4, 4};
  int unsigned stop_cycles[NumDir] = '{0, 0};

  // Checks
  int unsigned drain_cycles = 3000;
  int unsigned latency_limit = 64;
  int unsigned order_wait_limit = 8;
  bit verbose = 0;

  function new();
    foreach (error_ppm[d, s]) error_ppm[d][s] = 0;
    if ($test$plusargs("verbose")) verbose = 1;
  endfunction

  function void set_mode(int dir, width_e w, bit rev, rate_e r);
    width[dir] = w;
    reverse[dir] = rev;
    rate[dir] = r;
  endfunction

  function string describe();
    string text = "";
    for (int d = 0; d < NumDir; d++) begin
      text = {text, $sformatf("dir %0d: x%0d%s %0dG, start seq %0d, far delay %0d; ", d,
                              1 << width[d], pick(reverse[d], " reversed", ""), 8 * (rate[d] + 1),
                              start_seq[d], far_delay[d])};
    end
    return text;
  endfunction

endclass

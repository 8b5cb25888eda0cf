// TX credit tests with compliant controllers

localparam int RACE_ROUNDS = 4;
localparam int RACE_ACCESSES = 60;
localparam int RACE_OWN_PCT = 30;

// Small limits after reset, own TLPs of both controllers and credits returned 8 to 48 cycles late
task automatic test_own_credit_race();
  progress("small TX limits and compliant controllers on both sides, from reset");
  for (int s = 0; s < 2; s++) begin
    env.cfg[s].window = '{
        2,
        $urandom_range(32, 16),
        $urandom_range(3, 1),
        $urandom_range(4, 2),
        $urandom_range(5, 2),
        $urandom_range(32, 16)
    };
    env.cfg[s].own_within_credit = 1;
    env.cfg[s].own_tlp_pct = RACE_OWN_PCT;
    env.cfg[s].credit_return_min = 8;
    env.cfg[s].credit_return_max = 48;
    progress($sformatf("side %0d limits PH %0d PD %0d NPH %0d NPD %0d CPLH %0d CPLD %0d", s,
                       env.cfg[s].window[0], env.cfg[s].window[1], env.cfg[s].window[2],
                       env.cfg[s].window[3], env.cfg[s].window[4], env.cfg[s].window[5]));
  end
  apply_reset(RESET_LOW_CYCLES);
  wait_cycles(80);
  setup_windows(0);
  set_noise(10, 60, 70);

  for (int round = 0; round < RACE_ROUNDS; round++) begin
    progress($sformatf("round %0d: reads and writes both ways through the direct windows", round));
    for (int i = 0; i < RACE_ACCESSES; i++) begin
      bit write = $urandom_range(1);
      random_access($urandom_range(1), write, $urandom_range(2, 1), write ? 256 : 512);
    end
    wait_idle(100000);
    for (int s = 0; s < 2; s++)
      progress($sformatf(
               "side %0d: %0d TLPs taken, own writes %0d, reads %0d, completions %0d, %0d offered within %0d cycles of an own rise",
               s,
               env.cfg[s].tx_tlps,
               race_link(s).own_count[OWN_WRITE],
               race_link(s).own_count[OWN_READ],
               race_link(s).own_count[OWN_COMPLETION],
               race_link(s).races,
               race_link(s).race_window
               ));
  end

  // Check that every kind of own TLP was committed, and that bridge TLPs met own rises
  for (int s = 0; s < 2; s++)
  for (int kind = 0; kind < 3; kind++)
    env.scoreboard.check(race_link(s).own_count[kind] > 0, $sformatf(
                         "side %0d controller committed no own TLP of kind %0d", s, kind));
  env.scoreboard.check(race_link(SIDE_E).races + race_link(SIDE_H).races > 0,
                       "no TLP was offered soon after an own_consumed rise");
endtask

function automatic gva_tb_tx_credit race_link(int side);
  return (side == SIDE_E) ? u_ctl_e.link : u_ctl_h.link;
endfunction

function automatic bit is_credit_test(string name);
  return name inside {"own_credit_race"};
endfunction

task automatic run_credit_test(string name);
  case (name)
    "own_credit_race": test_own_credit_race();
    default: ;
  endcase
endtask

// One channel's settings as software writes them

class kt_ch_settings;

  rand bit           enable;
  rand bit [2:0]     mode;
  rand bit           fall_edge;
  rand bit           stream;
  rand bit           arm_source;
  rand bit [1:0]     partner;
  rand int unsigned  sample;
  rand int unsigned  gate;
  rand int unsigned  holdoff;
  rand int unsigned  timeout;
  longint unsigned   nominal;
  int unsigned       block;

  // short gates only: the simulation must stay near a minute
  constraint c_short {
    enable == 1;
    mode == 0;
    stream == 0;
    arm_source == 0;
    holdoff == 0;
    sample inside {[96 : 2400]};
    gate inside {[1 : 40]};
    sample * gate inside {[960 : 12000]};
    timeout inside {[2000 : 20000]};
  }

  function new(int channel = 0);
    enable = 1'b0;
    mode = 3'd0;
    fall_edge = 1'b0;
    stream = 1'b0;
    arm_source = 1'b0;
    partner = 2'(channel);
    sample = 96_000;
    gate = 1_000;
    holdoff = 0;
    timeout = 96_000_000;
    nominal = 64'd655_360_000_000;
    block = 100;
  endfunction

  function bit [31:0] cfg_word();
    bit [31:0] word;
    word = '0;
    word[CFG_ENABLE_BIT] = enable;
    word[CFG_MODE_LSB +: 3] = mode;
    word[CFG_FALL_BIT] = fall_edge;
    word[CFG_STREAM_BIT] = stream;
    word[CFG_ARM_SOURCE_BIT] = arm_source;
    word[CFG_PARTNER_LSB +: 2] = partner;
    return word;
  endfunction

  function void set_nominal_hz(real hz);
    nominal = uint64_t'(hz * 65536.0);
  endfunction

  function kt_ch_settings copy();
    kt_ch_settings other;
    other = new();
    other.enable = enable;
    other.mode = mode;
    other.fall_edge = fall_edge;
    other.stream = stream;
    other.arm_source = arm_source;
    other.partner = partner;
    other.sample = sample;
    other.gate = gate;
    other.holdoff = holdoff;
    other.timeout = timeout;
    other.nominal = nominal;
    other.block = block;
    return other;
  endfunction

  function string describe();
    return $sformatf("enable %0d mode %0d fall %0d S %0d G %0d timeout %0d holdoff %0d",
                     enable, mode, fall_edge, sample, gate, timeout, holdoff);
  endfunction

endclass

// Backdoor of the channel model beside this instance, reached upward as u_model
module tb_channel_proxy
  import chw_pkg::*;
  import tb_hbmc_pkg::*;
#(
    parameter int CHANNEL = 0
) ();

  class proxy_impl extends channel_proxy;

    function void set_timing(timing_t timing);
      u_model.set_timing(timing);
    endfunction

    function void set_random_init(bit enable, int seed);
      u_model.set_storage_init(enable, seed);
    endfunction

    function void read_burst(int pc, int bank, int row, int col,
                             output logic [BURST_UI*DQ_BITS-1:0] data,
                             output logic [BURST_UI-1:0][ECC_BITS-1:0] ecc);
      hbm3_model_pkg::burst_t value;
      value = u_model.backdoor_read(pc, bank, row, col);
      data  = value.data;
      ecc   = value.ecc;
    endfunction

    function void write_burst(int pc, int bank, int row, int col, logic [BURST_UI*DQ_BITS-1:0] data,
                              logic [BURST_UI-1:0][ECC_BITS-1:0] ecc);
      hbm3_model_pkg::burst_t value;
      value = u_model.backdoor_read(pc, bank, row, col);
      value.data = data;
      value.ecc = ecc;
      u_model.backdoor_write(pc, bank, row, col, value);
    endfunction

    function void inject_read_pin(int pc, int pin, int bursts);
      u_model.inject_read_pin(pc, pin, hbm3_model_pkg::PIN_FLIP, bursts);
    endfunction

    function void inject_read_dpar(int pc, int bursts);
      u_model.inject_read_dpar(pc, bursts);
    endfunction

    function void inject_sev(int pc, int code, int bursts);
      u_model.inject_sev(pc, SEV_BITS'(code), bursts);
    endfunction

    function void inject_aerr(bit [2:0] per_ck);
      u_model.inject_aerr(per_ck);
    endfunction

    function void inject_read_dbi(int pc, int lane, int bursts);
      u_model.inject_read_dbi(pc, lane, bursts);
    endfunction

    function void clear_injections(int pc);
      u_model.clear_injections(pc);
    endfunction

    function int violation_total();
      return u_model.violation_total();
    endfunction

    function void ecc_checks(output int code, output int zero);
      u_model.ecc_checks(code, zero);
    endfunction

    function int refresh_debt(int pc, int sid);
      return u_model.refresh_debt(pc, sid);
    endfunction

    function int refresh_window(int pc, int sid);
      return u_model.refresh_window(pc, sid);
    endfunction

    function bit refresh_round_open(int pc);
      return u_model.refresh_round_open(pc);
    endfunction

    function longint refresh_next_due();
      return u_model.refresh_next_due();
    endfunction

    function void start_refresh_count();
      u_model.start_refresh_count();
    endfunction

    function int raa_count(int pc, int bank);
      return u_model.raa_count(pc, bank);
    endfunction

    function logic [7:0] mr_value(int address);
      return u_model.mr_value(address);
    endfunction

    function void set_device_rfm(bit rfm, bit arfm);
      u_model.set_device_rfm(rfm, arfm);
    endfunction

    function void set_raa_level(int level, int imt, int mmt, int dec);
      u_model.set_raa_level(level, imt, mmt, dec);
    endfunction

    function void set_raasrf(int ck_count);
      u_model.set_raasrf(ck_count);
    endfunction

    function void set_raa_limit_always(bit on);
      u_model.set_raa_limit_always(on);
    endfunction

    function bit bank_open(int pc, int bank);
      return u_model.bank_open(pc, bank);
    endfunction

    function int power_state();
      return int'(u_model.power_state());
    endfunction

    function void set_train_row(int pc, bit enable, int row);
      u_model.set_train_row(pc, enable, row);
    endfunction

    function void set_wdqs2ck_bit(int op_bit);
      u_model.set_wdqs2ck_bit(op_bit);
    endfunction

    function void set_wdqs_edge(int pc, int code);
      u_model.set_wdqs_edge(pc, code);
    endfunction

    function void set_wdqs_period(int pc, int half_ck);
      u_model.set_wdqs_period(pc, half_ck);
    endfunction

    function void set_wdqs_noise(int pc, int width, int percent);
      u_model.set_wdqs_noise(pc, width, percent);
    endfunction

    function void set_dbi_eye(int pc, int lane, int write_low, int write_high, int read_low,
                              int read_high);
      u_model.set_dbi_eye(pc, lane, write_low, write_high, read_low, read_high);
    endfunction

    function void clear_dbi_eyes();
      u_model.clear_dbi_eyes();
    endfunction

    function void set_read_eye(int pc, int group, int low, int high);
      u_model.set_read_eye(pc, group, low, high);
    endfunction

    function void set_write_eye(int pc, int group, int low, int high);
      u_model.set_write_eye(pc, group, low, high);
    endfunction

    function void set_write_eye_stuck(bit stuck);
      u_model.set_write_eye_stuck(stuck);
    endfunction

    function void set_read_eye_stuck(bit stuck);
      u_model.set_read_eye_stuck(stuck);
    endfunction

    function void expect_write_off_eye(bit expected);
      u_model.expect_write_off_eye(expected);
    endfunction

    function int write_off_eye_count();
      return u_model.write_off_eye_count();
    endfunction

    function void wdqs_count_clear();
      u_model.wdqs_count_clear();
    endfunction

    function longint wdqs_pulse_count(int pc);
      return u_model.wdqs_pulse_count(pc);
    endfunction

    function longint wdqs_stray_count(int pc);
      return u_model.wdqs_stray_count(pc);
    endfunction

    function longint wdqs_split_count(int pc);
      return u_model.wdqs_split_count(pc);
    endfunction

    function longint wdqs_first_run(int pc);
      return u_model.wdqs_first_run(pc);
    endfunction

    function longint wdqs_last_run(int pc);
      return u_model.wdqs_last_run(pc);
    endfunction

    function int train_mode_violations();
      return u_model.violation_count(hbm3_model_pkg::V_TRAIN_MODE);
    endfunction

  endclass

  function automatic channel_proxy make();
    proxy_impl impl;
    impl = new();
    impl.channel = CHANNEL;
    return impl;
  endfunction

endmodule

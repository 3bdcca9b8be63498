// Backdoor of one channel model, implemented beside each model instance so
// that tests can reach any channel by index
virtual class channel_proxy;

  int channel;

  pure virtual function void set_timing(timing_t timing);
  pure virtual function void set_random_init(bit enable, int seed);
  pure virtual function void read_burst(int pc, int bank, int row, int col,
                                        output logic [BURST_UI*DQ_BITS-1:0] data,
                                        output logic [BURST_UI-1:0][ECC_BITS-1:0] ecc);
  pure virtual function void write_burst(int pc, int bank, int row, int col,
                                         logic [BURST_UI*DQ_BITS-1:0] data,
                                         logic [BURST_UI-1:0][ECC_BITS-1:0] ecc);
  // Read faults apply to the next bursts read on the PC, every one if negative
  pure virtual function void inject_read_pin(int pc, int pin, int bursts);
  pure virtual function void inject_read_dpar(int pc, int bursts);
  pure virtual function void inject_sev(int pc, int code, int bursts);
  // AERR per CK in the next cycle only
  pure virtual function void inject_aerr(bit [2:0] per_ck);
  pure virtual function void inject_read_dbi(int pc, int lane, int bursts);
  pure virtual function void clear_injections(int pc);
  pure virtual function int violation_total();
  // Write bursts whose ECC pins were checked against the code and against zero
  pure virtual function void ecc_checks(output int code, output int zero);
  pure virtual function int refresh_debt(int pc, int sid);
  pure virtual function int refresh_window(int pc, int sid);
  // Some SID of the PC has a REFpb round partly done
  pure virtual function bit refresh_round_open(int pc);
  pure virtual function int raa_count(int pc, int bank);
  // Half of the device's next tREFI accrual, -1 in self-refresh
  pure virtual function longint refresh_next_due();
  pure virtual function void start_refresh_count();
  pure virtual function logic [7:0] mr_value(int address);
  pure virtual function void set_device_rfm(bit rfm, bit arfm);
  pure virtual function void set_raa_level(int level, int imt, int mmt, int dec);
  pure virtual function void set_raasrf(int ck_count);
  // RAAMMT checked also where the device ignores RFM
  pure virtual function void set_raa_limit_always(bit on);
  pure virtual function bit bank_open(int pc, int bank);
  // 0 active, 1 power-down, 2 self-refresh
  pure virtual function int power_state();
  // Training: reserved row, WDQS edge, deskew eyes and the WDQS pulse counters
  pure virtual function void set_train_row(int pc, bit enable, int row);
  pure virtual function void set_wdqs2ck_bit(int op_bit);
  pure virtual function void set_wdqs_edge(int pc, int code);
  pure virtual function void set_wdqs_period(int pc, int half_ck);
  pure virtual function void set_wdqs_noise(int pc, int width, int percent);
  pure virtual function void set_dbi_eye(int pc, int lane, int write_low, int write_high,
                                         int read_low, int read_high);
  pure virtual function void clear_dbi_eyes();
  pure virtual function void set_read_eye(int pc, int group, int low, int high);
  pure virtual function void set_write_eye(int pc, int group, int low, int high);
  pure virtual function void set_write_eye_stuck(bit stuck);
  pure virtual function void set_read_eye_stuck(bit stuck);
  // Host writes off their write eye counted instead of flagged
  pure virtual function void expect_write_off_eye(bit expected);
  pure virtual function int write_off_eye_count();
  pure virtual function void wdqs_count_clear();
  pure virtual function longint wdqs_pulse_count(int pc);
  pure virtual function longint wdqs_stray_count(int pc);
  pure virtual function longint wdqs_split_count(int pc);
  pure virtual function longint wdqs_first_run(int pc);
  pure virtual function longint wdqs_last_run(int pc);
  pure virtual function int train_mode_violations();

endclass

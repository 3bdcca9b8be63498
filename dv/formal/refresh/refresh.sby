[tasks]
round_clear ledger_switch prove
round_once ledger_switch bmc
rfm prove
raa prove
round_clear_sid1 prove
raa_sid1 prove
debt_ab ledger_ab bmc
debt_pb ledger_pb bmc
window ledger_pull_in bmc
progress_ab ledger_ab bmc
progress_pb ledger_pb bmc
debt_pd_ab ledger_pd_ab bmc
debt_pd_pb ledger_pd_pb bmc
fallback_pb ledger_fallback_pb bmc
fallback_ab ledger_fallback_ab bmc
refi_change_ab ledger_refi_change_ab bmc
refi_change_pb ledger_refi_change_pb bmc
fallback_reach ledger_fallback_pb cover
spare_ab ledger_fallback_ab bmc
spare_reach ledger_fallback_ab cover

[options]
prove: mode prove
bmc: mode bmc
cover: mode cover
debt_ab: depth 60
debt_pb: depth 50
window: depth 40
round_once: depth 32
progress_ab: depth 40
progress_pb: depth 40
debt_pd_ab: depth 48
debt_pd_pb: depth 40
fallback_pb: depth 48
fallback_ab: depth 48
refi_change_ab: depth 36
refi_change_pb: depth 36
fallback_reach: depth 24
spare_ab: depth 16
spare_reach: depth 16

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
ledger_ab: read_slang -DFORMAL --top chw_refresh_formal -G PER_BANK=0 -G REFI_MIN=30 -G REFI_MAX=36 -F files.f
ledger_pb: read_slang -DFORMAL --top chw_refresh_formal -G PER_BANK=1 -G REFI_MIN=30 -G REFI_MAX=36 -G PROGRESS_BOUND=16 -F files.f
ledger_pd_ab: read_slang -DFORMAL --top chw_refresh_formal -G PER_BANK=0 -G POWER_DOWN=1 -G REFI_MIN=30 -G REFI_MAX=36 -F files.f
ledger_pd_pb: read_slang -DFORMAL --top chw_refresh_formal -G PER_BANK=1 -G POWER_DOWN=1 -G REFI_MIN=30 -G REFI_MAX=36 -G PROGRESS_BOUND=16 -F files.f
ledger_pull_in: read_slang -DFORMAL --top chw_refresh_formal -G MODE_SWITCH=1 -G PULL_IN=1 -G REFI_MIN=90 -G REFI_MAX=96 -F files.f
ledger_switch: read_slang -DFORMAL --top chw_refresh_formal -G MODE_SWITCH=1 -G PULL_IN=1 -G REFI_MIN=30 -G REFI_MAX=36 -F files.f
ledger_fallback_pb: read_slang -DFORMAL --top chw_refresh_formal -G PER_BANK=1 -G PRELOAD=1 -G REFI_MIN=36 -G REFI_MAX=42 -F files.f
ledger_fallback_ab: read_slang -DFORMAL --top chw_refresh_formal -G PER_BANK=0 -G PRELOAD=1 -G REFI_MIN=36 -G REFI_MAX=42 -F files.f
ledger_refi_change_ab: read_slang -DFORMAL --top chw_refresh_formal -G PER_BANK=0 -G PRELOAD=1 -G HOLD=1 -G REFI_MIN=36 -G REFI_MAX=60 -F files.f
ledger_refi_change_pb: read_slang -DFORMAL --top chw_refresh_formal -G PER_BANK=1 -G PRELOAD=1 -G HOLD=1 -G REFI_MIN=36 -G REFI_MAX=60 -F files.f
rfm: read_slang -DFORMAL --top chw_refresh_formal -G CHECK_LEDGER=0 -G CHECK_RFM=1 -F files.f
raa: read_slang -DFORMAL --top chw_refresh_formal -G CHECK_LEDGER=0 -G CHECK_RAA=1 -G RAA_BANK=0 -F files.f
round_clear_sid1: read_slang -DFORMAL --top chw_refresh_formal -G SID_BITS=1 -G MODE_SWITCH=1 -G PULL_IN=1 -G REFI_MIN=30 -G REFI_MAX=36 -F files.f
raa_sid1: read_slang -DFORMAL --top chw_refresh_formal -G SID_BITS=1 -G CHECK_LEDGER=0 -G CHECK_RAA=1 -G RAA_BANK=17 -F files.f
prep -top chw_refresh_formal
flatten
debt_ab: chformal -assert -remove c:* c:*debt_limit* %d c:*pull_in_limit* %d
debt_pb: chformal -assert -remove c:* c:*debt_limit* %d c:*pull_in_limit* %d
debt_pd_ab: chformal -assert -remove c:* c:*debt_limit* %d c:*pull_in_limit* %d c:*window_limit* %d c:*urgent_progress* %d
debt_pd_pb: chformal -assert -remove c:* c:*debt_limit* %d c:*pull_in_limit* %d c:*window_limit* %d c:*urgent_progress* %d
window: chformal -assert -remove c:* c:*window_limit* %d c:*pull_in_limit* %d
round_clear: chformal -assert -remove c:* c:*refab_clears_round* %d
round_clear_sid1: chformal -assert -remove c:* c:*refab_clears_round* %d
round_once: chformal -assert -remove c:* c:*refpb_once_per_round* %d
progress_ab: chformal -assert -remove c:* c:*urgent_progress* %d
progress_pb: chformal -assert -remove c:* c:*urgent_progress* %d
fallback_pb: chformal -assert -remove c:* c:*debt_limit* %d c:*pull_in_limit* %d c:*window_limit* %d
fallback_ab: chformal -assert -remove c:* c:*debt_limit* %d c:*pull_in_limit* %d c:*window_limit* %d
refi_change_ab: chformal -assert -remove c:* c:*debt_limit* %d c:*pull_in_limit* %d c:*window_limit* %d c:*hold_quiet* %d
refi_change_pb: chformal -assert -remove c:* c:*debt_limit* %d c:*pull_in_limit* %d c:*window_limit* %d c:*hold_quiet* %d
fallback_reach: chformal -assert -remove
fallback_reach: chformal -cover -remove c:* c:*fallback_debt* %d
spare_ab: chformal -assert -remove c:* c:*spare_rule_keeps* %d c:*spare_rule_ends* %d
spare_reach: chformal -assert -remove c:* c:*spare_rule_keeps* %d c:*spare_rule_ends* %d
spare_reach: chformal -cover -remove c:* c:*spare_rule_used* %d
~fallback_reach: select -assert-min 1 t:$assert t:$check %u
fallback_reach: select -assert-min 3 t:$cover t:$check %u

[files]
files.f
../../../rtl/pkg/chw_pkg.sv
../../../rtl/lib/chw_fifo.sv
../../../rtl/refresh/chw_refresh_pkg.sv
../../../rtl/refresh/chw_refresh_ledger.sv
../../../rtl/refresh/chw_refresh_raa.sv
../../../rtl/refresh/chw_refresh_pc.sv
../../../rtl/refresh/chw_refresh_mode.sv
../../../rtl/refresh/chw_refresh.sv
chw_refresh_props.sv
chw_refresh_formal.sv

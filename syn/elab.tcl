# full design through slang, checked for latches, loops and bad drivers
yosys -import
set root $::env(IW_ROOT)
read_slang -D IW_NO_ASSERT -f $root/rtl/iw_ofdm_rx.f --top iw_ofdm_rx
hierarchy -check -top iw_ofdm_rx
yosys proc
select -assert-none {t:$dlatch} {t:$adlatch} {t:$dlatchsr} {t:$sr}
flatten
opt_clean
check -assert
stat

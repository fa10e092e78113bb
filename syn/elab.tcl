# design through slang, checked for latches, loops and bad drivers, and its storage in flops
# written out per module for ram_check.py; IW_ELAB_TOP, IW_ELAB_FILELIST and IW_ELAB_PARAMS
# ("name value ...") take a unit or a module below it instead of the top
yosys -import
set root $::env(IW_ROOT)
set top [expr {[info exists ::env(IW_ELAB_TOP)] ? $::env(IW_ELAB_TOP) : "iw_ofdm_rx"}]
set filelist [expr {[info exists ::env(IW_ELAB_FILELIST)] ? $::env(IW_ELAB_FILELIST) : \
  "$root/rtl/iw_ofdm_rx.f"}]
set params {}
if {[info exists ::env(IW_ELAB_PARAMS)]} {
  foreach {name value} $::env(IW_ELAB_PARAMS) {
    lappend params -G $name=$value
  }
}
read_slang -D IW_NO_ASSERT --keep-hierarchy -f $filelist --top $top {*}$params
hierarchy -check -top $top
yosys proc
select -assert-none {t:$dlatch} {t:$adlatch} {t:$dlatchsr} {t:$sr}
design -save elaborated

# Storage per module, before flattening. Every memory but those of the RAM wrappers becomes
# word flops, so that an unpacked array and a packed vector are classified alike.
opt_clean
memory_collect
set modules [tee -q -s result.string select -list-mod =*]
foreach wrapper {iw_ram_1p iw_ram_2p} {
  if {[lsearch -glob $modules $wrapper*] >= 0} {
    setattr -set iw_wrapper_ram 1 $wrapper*/t:\$mem_v2
  }
}
memory_map -attr !iw_wrapper_ram
opt
write_json storage.json

design -load elaborated
flatten
opt_clean
check -assert
stat

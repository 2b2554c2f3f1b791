yosys -import

set root [file normalize [file dirname [info script]]/..]
set out $::env(EQUIV_OUT)
set top $::env(EQUIV_TOP)

# read as the flow does, then map both sides alike
foreach side {gold gate} {
  design -reset
  read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions --top $top \
    -I$root/rtl/include -D BRC_ASAP7_MACROS {*}$::env(EQUIV_[string toupper $side])
  setattr -unset init
  hierarchy -check -top $top
  synth -flatten -noabc -top $top
  tee -q -o $out/$side.stat stat

  # The AIGER writer takes only plain flops, so the asynchronous resets are
  # made synchronous on both sides, and every flop starts at zero.
  async2sync
  dffunmap
  delete t:\$scopeinfo
  aigmap
  setundef -zero -undriven -init
  write_aiger -zinit -map $out/$side.map $out/$side.aig
}

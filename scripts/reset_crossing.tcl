yosys -import

set macro_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# ELABORATE
foreach macro {fakeregfile_128x64 fakeregfile_64x64} {
  read_liberty -lib $macro_dir/$macro.lib
}
read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions \
  --top gpf_top -f rtl/gpf_syn.f
hierarchy -check -top gpf_top
yosys proc
flatten

# FLOPS CLEARED BY RST_NI AT ONCE
select -set cleared i:rst_ni %coe* %co1:+\[ALOAD,ARST,SET,CLR\] i:rst_ni %coe* %d

# Two flop stages lie in front of every cell that samples at an edge. After
# rst_ni falls, the cell takes at the first edge what the first stage held
# since the edge before, and at the second edge what the first stage took
# from the second. Neither stage may change between edges. Cones are taken a
# whole wire at a time, so a flop that drives another bit of a wire in a cone
# counts too.
proc check_stages {name} {
  select -set cone1 @$name %ci1 %cie*
  select -set stage1 @cone1 %ci1 @cone1 %d
  select -set cone2 @stage1 %ci1 %cie*
  select -set stage2 @cone2 %ci1 @cone2 %d
  select -assert-any @stage1
  select -assert-any @stage2

  log -header "$name: first-stage flops cleared by rst_ni"
  select -list @stage1 @cleared %i
  log -header "$name: second-stage flops cleared by rst_ni"
  select -list @stage2 @cleared %i
  log -header "$name: rst_ni in front of the sampling cells"
  select -list @cone1 i:rst_ni %i

  select -assert-none @stage1 @cleared %i
  select -assert-none @stage2 @cleared %i
  select -assert-none @cone1 i:rst_ni %i
}

# EXCHANGE OUTPUT GROUP
# The group is cleared from the third edge by the one first-stage flop that
# samples rst_ni.
select -set ports o:halo_*
select -set group @ports %cie* %ci1 @ports %cie* %d
select -set synchronous t:\$dff t:\$dffe t:\$sdff t:\$sdffe t:\$sdffce
log -header "Exchange output group flops"
select -list @group
select -assert-any @group
select -assert-none @group @synchronous %d
check_stages group

select -set group_cone @group %ci1 %cie*
select -set group_stage1 @group_cone %ci1 @group_cone %d
select -set live i:rst_ni %coe* %co1 @group_stage1 %i
log -header "group: first-stage flops that sample rst_ni"
select -list @live
select -assert-count 1 @live

# CAPTURE BUFFERS
# The link and frame buffer register files and the flag flops beside the link
# buffers. Their writes end at the third edge through enables that sample
# rst_ni, which this check leaves to review.
select -set link_flags w:*u_spy_link.flags_q %ci1:+\[Q\] w:*u_spy_link.flags_q %d
select -set buffers t:fakeregfile_* n:*u_spy.u_frame_* %i t:fakeregfile_* n:*u_spy_link.u_buffer* %i %u @link_flags %u
log -header "Capture buffer cells"
select -list @buffers
select -assert-count 6 t:fakeregfile_* @buffers %i
select -assert-any @link_flags
check_stages buffers

log -header "Reset crossing check passed"

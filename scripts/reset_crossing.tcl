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

  # A memory joins its ports by name, not by a wire, so the walk cannot
  # follow it, and none may lie in the cones.
  select -assert-none @cone1 @cone2 %u t:\$mem* %i
}

# First-stage flops that take rst_ni at their data input, which must all be
# single-bit enables that block the write or the group when cleared. The
# named selection holds the input wires of the sampling cells.
proc samplers {name count} {
  select -set cone1 @$name %cie*
  select -set stage1 @cone1 %ci1 @cone1 %d
  select -set sampling i:rst_ni %coe* %co1 @stage1 %i
  log -header "$name: first-stage flops that sample rst_ni"
  select -list @sampling
  select -assert-none @sampling r:WIDTH!=1 %i
  select -assert-count $count @sampling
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

select -set group_inputs @group %ci1 @group %d
samplers group_inputs 1

# CAPTURE BUFFERS
# The link and frame buffer register files and the flag flops beside the link
# buffers. Their writes end at the third edge through six single-bit enables
# that sample rst_ni: the trace write, the frame window and the four framers'
# capture valid bits. That each of them blocks the write when cleared is left
# to review.
select -set link_flags w:*u_spy_link.flags_q %ci1:+\[Q\] w:*u_spy_link.flags_q %d
select -set buffer_rams t:fakeregfile_* n:*u_spy.u_frame_* %i t:fakeregfile_* n:*u_spy_link.u_buffer* %i %u
select -set buffers @buffer_rams @link_flags %u
log -header "Capture buffer cells"
select -list @buffers
select -assert-count 6 @buffer_rams
select -assert-any @link_flags
check_stages buffers

# The write cones are taken a bit at a time here, because the control
# structure toward the link buffers carries the read side too.
splitnets
select -set link_flags t:\$dff n:*u_spy_link.?driver?flags_q* %i
select -set buffer_rams t:fakeregfile_* n:*u_spy.u_frame_* %i t:fakeregfile_* n:*u_spy_link.u_buffer* %i %u
select -set buffer_writes @buffer_rams %ci1:+\[wen_in,waddr_in,wdata_in,wmask_in\] @buffer_rams %d
select -set buffer_writes @buffer_writes @link_flags %ci1 @link_flags %d %u
samplers buffer_writes 6

log -header "Reset crossing check passed"

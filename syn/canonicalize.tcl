# Steps on the elaborated design before synthesis

# Register arrays of a few entries
#
# RAMs come through the wrappers, and the flow refuses any other array over
# SYNTH_MEMORY_MAX_BITS. A wide array of at most eight entries (the S-Buffer loader's double
# buffers or the ring's per-bank write queues) is a set of registers, since the smallest macro
# has 32 words, so it is mapped to flops here before that check.
set register_array_depth 8
memory_collect
foreach cell [tee -q -s result.string select -list t:\$mem_v2] {
  set index [string first "/" $cell]
  set module [string range $cell 0 [expr {$index - 1}]]
  set instance [string range $cell [expr {$index + 1}] end]
  set width [rtlil::get_param -uint $module $instance WIDTH]
  set size [rtlil::get_param -uint $module $instance SIZE]
  if {$size <= $register_array_depth && $width * $size > $::env(SYNTH_MEMORY_MAX_BITS)} {
    puts "canonicalize: $cell of $size x $width bits mapped to flops"
    memory_map "$module/$instance"
  }
}

# Copies of a flop
#
# A flop copied to split its fanout is declared with the keep attribute. We move the attribute to
# the flop cells, because a kept wire does not stop opt_merge from merging copies with the same
# inputs back into one flop.
set copies [tee -q -s result.string select -list w:* a:keep %i %ci1 {t:$*dff*} %i]
setattr -set keep 1 w:* a:keep %i %ci1 {t:$*dff*} %i
puts "canonicalize: [llength $copies] flops marked keep"

# Units kept as modules of their own in hierarchical synthesis
#
# The frontend runs with instance caching, so instances of a unit with the same parameters share
# one module and are mapped once. A unit that takes a group or SPU index gets one module per index.
if {$::env(SYNTH_HIERARCHICAL)} {
  set keep_units {
    esn_core esn_regs esn_seq esn_sched esn_dma esn_sbuf esn_mbuf esn_wfetch
    esn_group esn_spu esn_fetch esn_fetch_pair esn_fetch_walker esn_fetch_header esn_fetch_dispatch
    esn_gap_decoder esn_launch esn_im2col esn_mask_filter esn_accum
    esn_commit esn_neuron esn_gap_encoder esn_binner
  }

  # Module names are the unit name, then a dollar sign and the path of the first instance. A
  # black box keeps its plain name and is left alone.
  set present {}
  foreach module [tee -q -s result.string select -list-mod *] {
    set unit [lindex [split $module "\$"] 0]
    if {$unit ne $module && [lsearch -exact $keep_units $unit] >= 0} {
      dict set present $unit 1
    }
  }
  foreach unit [dict keys $present] {
    setattr -mod -set keep_hierarchy 1 "$unit\$*"
  }
  puts "canonicalize: [llength [tee -q -s result.string select -list-mod A:keep_hierarchy]] modules\
    of [dict size $present] units kept"
}

yosys -import

# copy flip-flops of every binding register in u_upset take their D input from the miter
# proof size: four entries, each binding a window (2 bits) and a first run (4 bits)
set binding_width 6
for {set entry 0} {$entry < 4} {incr entry} {
  for {set copy 0} {$copy < 3} {incr copy} {
    set low [expr {($entry * 3 + $copy) * $binding_width}]
    set high [expr {$low + $binding_width - 1}]
    connect -port "\$driver\$u_upset.g_entry\[$entry\].u_binding.copy\[$copy\]" D \
        "binding_copy_d\[$high:$low\]"
  }
}

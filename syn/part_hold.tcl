# Extra hold repair for the parts of vdl_sq

# A part takes many inputs one or two gates away from a flop, and against the ~250 ps clock
# tree each needs several buffers, more than the usual 20 percent limit of hold repair allows.
# In the assembled unit these inputs come from flops on the same tree and need none of them.
repair_timing -hold -hold_margin 0 -max_buffer_percent 60
detailed_placement
check_placement -verbose

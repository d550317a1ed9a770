# Deep recursion with branches that depend on depth, for the accuracy study
.org 0x80300000
.entry main
main:
    alu
    call deep
    c.alu
    call ping
    call tree
    j main

# Direct recursion 30 deep
.org 0x80300100
deep:
    c.alu
    br deep_base exit=30
    alu
d_in: br d_in_end period=TN
    c.alu
d_in_end:
    call deep
d_out: br d_out_end corr=d_in
    alu
d_out_end:
deep_base:
    c.ret

# Mutual recursion 24 deep
.org 0x80300300
ping:
    alu
    c.br ping_done exit=24
    call pong
ping_done:
    ret

.org 0x80300400
pong:
    c.alu
p_x: br p_x_end bias=0.9
    alu
p_x_end:
    call ping
    ret

# Two calls per level, as in a tree walk
.org 0x80300600
tree:
    alu
    br tree_leaf exit=3
    call tree_left
    call tree_right
tree_leaf:
    ret

.org 0x80300700
tree_left:
    c.alu
    br tl_leaf exit=4
    call tree_right
tl_leaf:
    ret

.org 0x80300800
tree_right:
    alu
    c.br tr_leaf exit=2
    call tree_left
tr_leaf:
    c.ret

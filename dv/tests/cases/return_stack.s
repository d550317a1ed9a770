# Calls and returns on wrong paths, a call whose return comes more than 128
# blocks later, and coroutine switches through pop-then-push
.org 0x80000000
main:
    alu
    call pick
    c.alu
    call far
    alu
    call co
    c.alu
    poppush
    alu
    j main

# A random branch decides between a nested call and an early return
.org 0x80000100
pick:
    c.alu
    br pick_leaf random
    call leaf
    c.alu
    ret
pick_leaf:
    c.ret

.org 0x80000180
leaf:
    alu
    c.br leaf_skip random
    call leaf2
leaf_skip:
    ret

.org 0x800001c0
leaf2:
    c.alu
    c.ret

# A function that runs 150 loop blocks before it returns
.org 0x80000200
far:
    alu
far_loop:
    c.alu
    br far_loop loop=150
    ret

# Coroutine: the caller and the routine switch twice through pop-then-push
.org 0x80000300
co:
    alu
    c.poppush
    c.alu
    ret

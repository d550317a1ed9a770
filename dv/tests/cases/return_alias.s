# Chunks 0x80000000 and 0xc0004000 share a BTB set and tag. The call at
# offset 0 of the first and the plain jump at offset 0 of the second both
# go to tail, so the two blocks share one way, which each commit rewrites
# with its own kind, and the backend redirects a block that finds the other
# kind there. tail runs 32 blocks before its return, so the jump's entry has
# committed when the return reads the top of stack.
.entry warm
.org 0x80000000
main:
    call tail
    call far
    j main

.org 0xc0004000
far:
    j tail

# Calls from a chunk of its own bring tail into the cache and the BTB
# first, so that fetch does not stall on tail in the loop above
.org 0x80000400
warm:
    call tail
    br warm loop=4
    j main

# Each chunk of tail ends with two 2-byte instructions, so that the backend
# sends no confirming redirect for a 4-byte instruction at offset 14
.org 0x80001000
tail:
    .rept 32
    alu 7
    c.alu 2
    .endr
    ret

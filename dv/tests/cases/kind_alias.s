# Chunks 0x2468a0 and 0x29400d28a0 share a BTB set and tag. f calls t from
# offset 0 with a 4-byte call, and b jumps to t from offset 0 with a 4-byte
# jal x0, so each block finds the way that the other committed last, with
# the right target and the other kind. The stack never holds more than
# three entries, so every return that reads it must take the right target.
.entry h
.org 0x400000
h:
    c.jal m
again:
    j h

.org 0x420000
m:
    c.jal f
    ret

.org 0x2468a0
f:
    call t
    j b

.org 0x29400d28a0
b:
    jal x0 t

# The branch is taken 79 times and then falls through to the return
.org 0x600000
t:
    br t loop=80
    ret

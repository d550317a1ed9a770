# A dropped allocation record leaves a gap in the buffer, and the next
# push still drops its last position.
#
# The warm-up fills BTB set 0x10 with z0 to z3, so way 0 is the victim.
# A slow instruction then holds commits while several passes of the
# second loop are predicted against that state. At commit, b takes way 0,
# p (an alias of z0's chunk) invalidates way 0 and drops b's record, and
# the pushes of p_rest and c drop x's record past the gap, so a later
# copy of x allocates again instead of rewriting its way.
.org 0x80000000
main:
    c.alu
    j z0

.org 0x80000040
warm_tail:
    br main loop=20
    .stall 300
    alu
    .at 15
    c.alu

# Second loop, one block per chunk
.org 0x80000060
x:
    alu
    j a

.org 0x80000100
a:
    alu
    alu
    j b

.org 0x80010200
b:
    c.alu
    j p

.org 0xc0004200
p:
    c.alu
    c.alu
    alu
p_rest:
    alu
    j c

.org 0x80000180
c:
    c.alu
    br x loop=6
    j main

# Set 0x10, four tags
.org 0x80000200
z0:
    alu
    j z1

.org 0x80004200
z1:
    alu
    alu
    j z2

.org 0x80008200
z2:
    c.alu
    j z3

.org 0x8000c200
z3:
    alu
    alu
    alu
    j warm_tail

# Useful-bit reset of the ITP in a burst of indirect mispredictions.
#
# Eight dispatchers in a ring, each a jump to one of two handlers at random.
# Every handler jumps to the next dispatcher, so the path history holds the
# last eight random choices and the entries of all five tables keep turning
# over. Allocations that find every longer entry useful fail, and the failed
# allocations reach the useful-bit reset after about 5,500 dispatches.
.entry d0
.org 0x80000000
d0:
    jr h0a,h0b random
.org 0x80000100
d1:
    c.jr h1a,h1b random
.org 0x80000200
d2:
    jr h2a,h2b random
.org 0x80000300
d3:
    c.jr h3a,h3b random
.org 0x80000400
d4:
    jr h4a,h4b random
.org 0x80000500
d5:
    c.jr h5a,h5b random
.org 0x80000600
d6:
    jr h6a,h6b random
.org 0x80000700
d7:
    c.jr h7a,h7b random
.org 0x80010000
h0a:
    j d1
.org 0x80010042
h0b:
    c.j d1
.org 0x80011000
h1a:
    j d2
.org 0x80011042
h1b:
    c.j d2
.org 0x80012000
h2a:
    j d3
.org 0x80012042
h2b:
    c.j d3
.org 0x80013000
h3a:
    j d4
.org 0x80013042
h3b:
    c.j d4
.org 0x80014000
h4a:
    j d5
.org 0x80014042
h4b:
    c.j d5
.org 0x80015000
h5a:
    j d6
.org 0x80015042
h5b:
    c.j d6
.org 0x80016000
h6a:
    j d7
.org 0x80016042
h6b:
    c.j d7
.org 0x80017000
h7a:
    j d0
.org 0x80017042
h7b:
    c.j d0

# Random indirect jumps inside one chunk, so that commits in consecutive
# cycles and the blocks after a redirect meet on few ITP rows
.org 0x80000000
main:
    c.alu
    c.jr main,next random
next:
    c.alu
    c.jr main,next,last random
last:
    alu
    c.j main

# Nested loops with fixed trip counts and branches inside them, for the accuracy study
.org 0x80200000
.entry main
main:
    alu
outer:
    c.alu
middle:
    alu
    br skip_m period=TN
    c.alu
skip_m:
inner:
    c.alu
    br inner_odd period=TNT
    alu
inner_odd:
    c.br inner loop=5
    alu
    br middle loop=3
    c.alu
    br outer loop=7
    call counted
    call triangle
    j main

# A twelve-trip loop whose body spans two chunks
.org 0x80200400
counted:
    c.alu
body:
    alu 6
    c.br body_skip period=TTTN
    alu 3
body_skip:
    br body loop=12
    ret

# Loops of 2, 3 and 9 trips back to back
.org 0x80200800
triangle:
t_1:
    alu
    c.br t_1 loop=2
t_2:
    c.alu
    br t_2 loop=3
t_3:
    alu
    c.br t_3_x period=NNNNT
    c.alu
t_3_x:
    br t_3 loop=9
    ret

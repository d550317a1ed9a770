# Correlated branch triples at several distances, for the accuracy study
.org 0x80100000
.entry main
main:
    call near
    call spread
    call wide
    j main

# Adjacent triples: the third follows the two before it
.org 0x80100100
near:
n_a: br n_a_end random
    alu
n_a_end:
n_b: c.br n_b_end random
    c.alu
n_b_end:
n_c: br n_c_end corr=n_a^n_b
    alu
n_c_end:
n_d: br n_d_end random
    alu 2
n_d_end:
n_e: br n_e_end corr=n_d&n_a
    c.alu
n_e_end:
    ret

# A triple with a fixed-count loop between its members
.org 0x80100400
spread:
s_a: br s_a_end bias=0.5
    alu
s_a_end:
    alu
s_loop:
    c.alu
    br s_loop loop=6
s_b: c.br s_b_end random
    alu
s_b_end:
s_loop2:
    alu
    c.br s_loop2 loop=4
s_c: br s_c_end corr=!s_a|s_b
    alu
s_c_end:
    ret

# Members in different functions, with biased branches between them
.org 0x80100800
wide:
w_a: br w_a_end random
    alu
w_a_end:
    call filler
w_b: br w_b_end random
    alu
w_b_end:
    call filler
w_c: c.br w_c_end corr=w_a^w_b
    alu
w_c_end:
    ret

.org 0x80100c00
filler:
    alu
f_1: br f_1_end bias=0.95
    c.alu
f_1_end:
f_2: br f_2_end period=TTN
    alu
f_2_end:
    ret

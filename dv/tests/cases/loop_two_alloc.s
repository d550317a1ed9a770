# Two loop allocations in one commit.
#
# Each copy runs a loop whose branch opens its block, with a second branch in
# slot 1 that is reached only at the exits. A random branch in a shared
# subroutine keeps TAGE from predicting the exits. The loop exits after three
# taken iterations seven times, then once after two, which the confident loop
# entry predicts wrongly. That entry is invalidated when its block commits,
# and the slow instruction in the block holds that commit until the next exit
# has read the entry and overridden TAGE. At that exit the slot-1 branch is
# taken for the first time as a slot, so it too misses in the loop predictor
# and both slots allocate. Each copy gives this at most once.
.org 0x80000000
main:
    j head0

.org 0x80008000
noise:
    br quiet random
    c.alu
quiet:
    ret

.org 0x80010000
head0:
    call noise
    j body0
.org 0x80010100
body0:
.stall 100
    c.alu
    c.br head0 period=TTTNTTTNTTTNTTTNTTTNTTTNTTTNTTN
    c.br .next period=NNTNNNNNT
    c.alu
    j out0
.org 0x80010200
out0:
    c.br head0 loop=16
    j head1

.org 0x80011000
head1:
    call noise
    j body1
.org 0x80011100
body1:
.stall 100
    c.alu
    c.br head1 period=TTTNTTTNTTTNTTTNTTTNTTTNTTTNTTN
    c.br .next period=NNTNNNNNT
    c.alu
    j out1
.org 0x80011200
out1:
    c.br head1 loop=16
    j head2

.org 0x80012000
head2:
    call noise
    j body2
.org 0x80012100
body2:
.stall 100
    c.alu
    c.br head2 period=TTTNTTTNTTTNTTTNTTTNTTTNTTTNTTN
    c.br .next period=NNTNNNNNT
    c.alu
    j out2
.org 0x80012200
out2:
    c.br head2 loop=16
    j head3

.org 0x80013000
head3:
    call noise
    j body3
.org 0x80013100
body3:
.stall 100
    c.alu
    c.br head3 period=TTTNTTTNTTTNTTTNTTTNTTTNTTTNTTN
    c.br .next period=NNTNNNNNT
    c.alu
    j out3
.org 0x80013200
out3:
    c.br head3 loop=16
    j head4

.org 0x80014000
head4:
    call noise
    j body4
.org 0x80014100
body4:
.stall 100
    c.alu
    c.br head4 period=TTTNTTTNTTTNTTTNTTTNTTTNTTTNTTN
    c.br .next period=NNTNNNNNT
    c.alu
    j out4
.org 0x80014200
out4:
    c.br head4 loop=16
    j head5

.org 0x80015000
head5:
    call noise
    j body5
.org 0x80015100
body5:
.stall 100
    c.alu
    c.br head5 period=TTTNTTTNTTTNTTTNTTTNTTTNTTTNTTN
    c.br .next period=NNTNNNNNT
    c.alu
    j out5
.org 0x80015200
out5:
    c.br head5 loop=16
    j head6

.org 0x80016000
head6:
    call noise
    j body6
.org 0x80016100
body6:
.stall 100
    c.alu
    c.br head6 period=TTTNTTTNTTTNTTTNTTTNTTTNTTTNTTN
    c.br .next period=NNTNNNNNT
    c.alu
    j out6
.org 0x80016200
out6:
    c.br head6 loop=16
    j head7

.org 0x80017000
head7:
    call noise
    j body7
.org 0x80017100
body7:
.stall 100
    c.alu
    c.br head7 period=TTTNTTTNTTTNTTTNTTTNTTTNTTTNTTN
    c.br .next period=NNTNNNNNT
    c.alu
    j out7
.org 0x80017200
out7:
    c.br head7 loop=16
    j head0

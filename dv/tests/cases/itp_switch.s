# A switch through a jump table (jalr that neither links nor returns), calls
# through jalr that link (kind 7), and the jal forms with and without a link
.org 0x80000000
main:
    alu
    jalr zero a5 case0,case1,case2,case3 period=0,1,2,3,1,0,2
    c.alu

.org 0x80000200
case0:
    c.alu
    jal x0 join
.org 0x80000240
case1:
    alu
    jal zero join
.org 0x80000280
case2:
    c.alu 2
    c.j join
.org 0x800002c2
case3:
    alu
    jal x0 join

.org 0x80000400
join:
    jal ra helper
    jalr ra a5 virt0,virt1 period=0,0,1
    jal x0 more

.org 0x80000500
more:
    c.jalr virt1,virt0 random
    jalr x1 t1 virt0,virt1,virt2 cycle
    jal x0 main

.org 0x80000600
helper:
    c.alu
    ret
.org 0x80000640
virt0:
    alu
    c.ret
.org 0x80000682
virt1:
    c.alu
    jalr zero ra
.org 0x800006c4
virt2:
    alu 2
    ret

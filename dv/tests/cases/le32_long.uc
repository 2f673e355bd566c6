# le32 with programs of very different lengths, for engine ordering

program le32_long
type_offset 1

entry 0x61 add
entry 0x64 delete
entry 0x65 execute

# One microword
delete:
  x dest=0 off=12 w=4 ; x dest=8 off=4 w=8 ; x dest=4 off=2 w=2 ; end action=0x24

# Two microwords, or nineteen when the low flags byte is below 128
add:
  x dest=0 off=12 w=4 ; x dest=8 off=4 w=8 ; x slot=2 dest=63 off=2 w=1 ; branch if=lt slot=2 imm=128 to=add_long
  x dest=24 off=20 w=4 ; conv binary dest=16 off=16 w=4 signed scale=2 ; end action=0x21

add_long:
  x dest=24 off=20 w=4 ; next
  x dest=28 off=24 w=1 ; next
  x dest=29 off=25 w=1 ; next
  x dest=30 off=26 w=1 ; next
  x dest=31 off=27 w=1 ; next
  x dest=32 off=28 w=1 ; next
  x dest=33 off=29 w=1 ; next
  x dest=34 off=30 w=1 ; next
  x dest=35 off=31 w=1 ; next
  x dest=36 off=2 w=2 ; next
  x slot=1 dest=63 off=3 w=1 ; branch if=ge slot=1 imm=0 to=add_tail
  x dest=38 off=0 w=1 ; end action=0x2E

add_tail:
  x dest=38 off=1 w=1 ; next
  x dest=4 off=3 w=1 ; next
  x dest=5 off=2 w=1 ; next
  x dest=6 off=13 w=1 ; next
  x dest=7 off=12 w=1 ; next
  x dest=39 off=0 w=1 ; next
  conv binary dest=16 off=16 w=4 signed scale=2 ; end action=0x22

# Thirty-five microwords, with a branch on the type byte that is never taken
execute:
  x dest=0 off=12 w=4 ; x dest=8 off=4 w=8 ; x slot=2 dest=63 off=1 w=1 ; branch if=ne slot=2 imm=0x65 to=execute_odd
  x dest=24 off=20 w=4 ; next
  x dest=16 off=24 w=1 ; next
  x dest=17 off=25 w=1 ; next
  x dest=18 off=26 w=1 ; next
  x dest=19 off=27 w=1 ; next
  x dest=20 off=28 w=1 ; next
  x dest=21 off=29 w=1 ; next
  x dest=22 off=30 w=1 ; next
  x dest=23 off=31 w=1 ; next
  x dest=28 off=32 w=1 ; next
  x dest=29 off=33 w=1 ; next
  x dest=30 off=34 w=1 ; next
  x dest=31 off=35 w=1 ; next
  x dest=32 off=36 w=1 ; next
  x dest=33 off=37 w=1 ; next
  x dest=34 off=38 w=1 ; next
  x dest=35 off=39 w=1 ; next
  x dest=36 off=40 w=1 ; next
  x dest=37 off=41 w=1 ; next
  x dest=38 off=42 w=1 ; next
  x dest=39 off=43 w=1 ; next
  x dest=4 off=44 w=1 ; next
  x dest=5 off=45 w=1 ; next
  x dest=6 off=46 w=1 ; next
  x dest=7 off=47 w=1 ; next
  x dest=12 off=2 w=2 ; next
  x dest=14 off=0 w=1 ; next
  x dest=15 off=1 w=1 ; next
  x dest=4 off=3 w=1 ; next
  x dest=5 off=2 w=1 ; next
  x dest=6 off=44 w=1 ; next
  x dest=7 off=45 w=1 ; next
  conv binary dest=16 off=16 w=4 signed scale=2 ; next
  x dest=24 off=20 w=4 ; end action=0x23

execute_odd:
  end action=0x2F

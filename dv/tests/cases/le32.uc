# Little-endian binary, 32-bit message sequence numbering

program le32
type_offset 1

entry 0x61 add
entry 0x64 delete
entry 0x65 execute

add:
  x dest=0 off=12 w=4 ; x dest=8 off=4 w=8 ; x dest=24 off=20 w=4 ; x dest=32 off=24 w=8 ; conv binary dest=16 off=16 w=4 signed scale=2 ; end action=1

delete:
  x dest=0 off=12 w=4 ; x dest=8 off=4 w=8 ; x dest=4 off=2 w=2 ; end action=2

execute:
  x dest=0 off=12 w=4 ; x dest=8 off=4 w=8 ; x dest=24 off=20 w=4 ; x dest=4 off=2 w=2 ; conv binary dest=16 off=16 w=4 signed scale=2 ; next
  x dest=32 off=32 w=8 ; x dest=28 off=40 w=4 ; end action=3

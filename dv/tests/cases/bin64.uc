# Big-endian fixed binary, packet sequence numbering

program bin64
type_offset 2

entry 0x41 add
entry 0x58 cancel
entry 0x54 trade

add:
  x dest=0 off=4 w=4 be ; x dest=8 off=8 w=8 be ; x dest=24 off=24 w=4 be ; x dest=4 off=3 w=1 ; conv binary dest=16 off=16 w=8 be signed scale=4 ; end action=1

cancel:
  x dest=0 off=4 w=4 be ; x dest=8 off=8 w=8 be ; x dest=24 off=16 w=4 be ; end action=2

trade:
  x dest=0 off=4 w=4 be ; x dest=8 off=8 w=8 be ; x dest=24 off=24 w=4 be ; x dest=4 off=3 w=1 ; conv binary dest=16 off=16 w=8 be signed scale=4 ; next
  x dest=28 off=32 w=8 be ; end action=3

# bin64 with the order ID and instrument swapped and its own action codes

program bin64_alt
type_offset 2

entry 0x41 add
entry 0x58 cancel
entry 0x54 trade

add:
  x dest=8 off=4 w=4 be ; x dest=0 off=8 w=8 be ; x dest=24 off=24 w=4 be ; x dest=12 off=3 w=1 ; conv binary dest=16 off=16 w=8 be signed scale=4 ; end action=0x11

cancel:
  x dest=8 off=4 w=4 be ; x dest=0 off=8 w=8 be ; x dest=24 off=16 w=4 be ; end action=0x12

trade:
  x dest=8 off=4 w=4 be ; x dest=0 off=8 w=8 be ; x dest=24 off=24 w=4 be ; x dest=12 off=3 w=1 ; conv binary dest=16 off=16 w=8 be signed scale=4 ; next
  x dest=28 off=32 w=8 be ; end action=0x13

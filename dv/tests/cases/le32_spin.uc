# le32 programs that never reach end

program le32_spin
type_offset 1

entry 0x61 spin
entry 0x64 spin
entry 0x65 spin

spin:
  x dest=0 off=12 w=4 ; x dest=8 off=4 w=8 ; next
  x dest=4 off=2 w=2 ; jump to=spin

# Stop-bit integers with ASCII prices

program stopbit
type_offset 1

entry 0x4E new
entry 0x43 cancel

# Fields are counted from the cursor, so the length and type bytes are
# stepped over first.
new:
  adv bytes 2 ; next
  x dest=0 field=0 w=4 ; x dest=8 field=1 w=8 ; x dest=24 field=2 w=4 ; x dest=4 field=4 w=1 ; conv ascii dest=16 field=3 ; end action=1

cancel:
  adv bytes 2 ; next
  x dest=0 field=0 w=4 ; x dest=8 field=1 w=8 ; end action=2

// Reference model interpretation choices

#ifndef PFH_CHOICES_H
#define PFH_CHOICES_H

// Each constant settles one point the interface specification leaves open.
// The model README lists them with the reading taken. Flip one here to try
// the other reading against the block.
namespace pfh {
namespace choice {

// Registers

// A write to a read-only register is refused like an unmapped access
constexpr bool kReadOnlyWriteIsError = true;

// Microcode words 0 to 2 are staged in one register shared by all slots
constexpr bool kSharedMicrowordStaging = true;

// Filter and header

// A frame that ends inside its UDP header is malformed and never admitted
constexpr bool kShortUdpHeaderIsMalformed = true;

// A session ID keeps all 64 bits of a 64-bit field
constexpr bool kSessionIdIs32Bits = false;

// Tracker

// The high-water check fires when QUOTA - (held + packet) < HIGH_WATER.
// The other reading also fires with exactly HIGH_WATER blocks free.
constexpr bool kHighWaterInclusive = false;

// With FIRST_SEEN a 32-bit first sequence is zero-extended, as no P exists
// yet to extend it against. The other reading extends it against FIRST_SEQ.
constexpr bool kFirstSeenExtendsAgainstFirstSeq = false;

// Enabling a feed clears its tracker, so the next packet sets the session
constexpr bool kEnableResetsTracker = true;

// A fill of a gap whose publishing declaration still waits in the block for
// the packets in flight is placed at its decision, behind the held run that
// the declaration drains. The other reading places it right behind the
// declaration's gap record.
constexpr bool kWaitingPublicationFillAtDecision = true;

// Framing

// A computed message length of zero or below is the zero-length fault
constexpr bool kNonPositiveLengthIsZero = true;

// Bytes after the counted messages are reported only when the accepted
// range reaches the packet's last unit
constexpr bool kTrailingBytesNeedRangeEnd = true;

// An emitted packet with the frame-error flag always ends with the error
// record, even when every unit of its range was released
constexpr bool kFrameErrorRecordWhenAllReleased = true;

// Inserted records carry the feed's SLOT like message records
constexpr bool kInsertedRecordsCarrySlot = true;

// Engine

// A slot raises the field-error flag only when it is used, that is when it
// writes a body byte or is the compared slot of a branch
constexpr bool kIdleSlotErrors = false;

// The converted-length advance lands on top of the next microword's own
// advance instead of replacing it
constexpr bool kConvertedAdvanceAdds = true;

// A byte-mode ASCII field that reaches the message end stops there without
// a field error
constexpr bool kAsciiStopsAtMessageEnd = true;

}  // namespace choice
}  // namespace pfh

#endif

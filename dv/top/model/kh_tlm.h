// Khanka-NVMe transaction-level model
#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <string>
#include <vector>

namespace kh {

// T10-DIF guard, bit-serial
uint16_t crc16_t10dif(const uint8_t* data, size_t length, uint16_t crc = 0);

struct Status {
  uint8_t sct = 0;
  uint8_t sc = 0;
  bool ok() const { return sct == 0 && sc == 0; }
  bool operator==(const Status& other) const { return sct == other.sct && sc == other.sc; }
  bool operator!=(const Status& other) const { return !(*this == other); }
  std::string text() const;
};

namespace st {
constexpr Status Success{0, 0x00};
constexpr Status InvalidOpcode{0, 0x01};
constexpr Status InvalidField{0, 0x02};
constexpr Status CidConflict{0, 0x03};
constexpr Status DataTransferError{0, 0x04};
constexpr Status InternalError{0, 0x06};
constexpr Status AbortRequested{0, 0x07};
constexpr Status InvalidNamespace{0, 0x0B};
constexpr Status SglSegmentInvalid{0, 0x0D};
constexpr Status SglLengthInvalid{0, 0x0F};
constexpr Status SglTypeInvalid{0, 0x11};
constexpr Status PrpOffsetInvalid{0, 0x13};
constexpr Status LbaOutOfRange{0, 0x80};
constexpr Status WriteFault{2, 0x80};
constexpr Status UnrecoveredRead{2, 0x81};
constexpr Status GuardError{2, 0x82};
constexpr Status AppTagError{2, 0x83};
constexpr Status RefTagError{2, 0x84};
constexpr Status AccessDenied{2, 0x86};
constexpr Status Deallocated{2, 0x87};
}  // namespace st

// Back-end status code to NVMe status
Status media_status(uint8_t code);

enum Opcode : uint8_t {
  OpFlush = 0x00,
  OpWrite = 0x01,
  OpRead = 0x02,
  OpWriteZeroes = 0x08,
  OpDsm = 0x09,
};

// PRINFO bits as placed in CDW12 bits 29:26
enum PrInfo : uint8_t {
  PrchkRef = 1,
  PrchkApp = 2,
  PrchkGuard = 4,
  Pract = 8,
};

struct NsFormat {
  bool valid = false;
  uint32_t lba_bytes = 512;
  uint32_t meta_bytes = 0;
  uint8_t pi_type = 0;
  uint64_t size_blocks = 0;

  bool has_pi() const { return meta_bytes == 8 && pi_type != 0; }
};

struct CtrlConfig {
  bool lean = false;
  uint32_t mdts_bytes = 512 * 1024;
  uint32_t namespaces = 8;
  std::array<NsFormat, 8> ns{};
};

struct Command {
  uint8_t opcode = OpRead;
  uint8_t fuse = 0;
  uint8_t psdt = 0;
  uint16_t cid = 0;
  uint32_t nsid = 1;
  uint64_t dptr1 = 0;
  uint64_t dptr2 = 0;
  uint64_t slba = 0;
  uint16_t nlb = 0;  // zero based
  bool fua = false;
  uint8_t prinfo = 0;
  bool deac = false;
  uint32_t ilbrt = 0;
  uint16_t apptag = 0;
  uint16_t appmask = 0;
  uint8_t dsm_nr = 0;  // zero based
  uint32_t dsm_attr = 0;

  void to_sqe(uint8_t out[64]) const;
  static Command from_sqe(const uint8_t in[64]);
  uint32_t blocks() const { return uint32_t(nlb) + 1; }
};

// Host memory as the model sees it
class HostView {
 public:
  virtual ~HostView() = default;
  virtual void read(uint64_t address, size_t length, uint8_t* out) const = 0;
  // True when an access to any byte of the range is answered with SLVERR
  virtual bool faulted(uint64_t address, size_t length, bool write) const = 0;
};

// Media contents as the model sees them
class MediaView {
 public:
  virtual ~MediaView() = default;
  // Block data followed by its metadata
  virtual std::vector<uint8_t> block(uint8_t ns, uint64_t lba) const = 0;
  // Back-end status code the media returns for a request covering these blocks
  virtual uint8_t error_code(uint8_t opcode, uint8_t ns, uint64_t lba, uint32_t blocks) const = 0;
};

struct Segment {
  uint64_t address = 0;
  uint32_t length = 0;
  bool bucket = false;
};

struct Walk {
  Status status = st::Success;
  std::vector<Segment> segments;
  std::vector<std::pair<uint64_t, uint32_t>> list_reads;  // list and segment bytes the walk must read
};

// With check_offsets false, a list entry with a nonzero offset does not end the walk, which gives the list entries
// that the command's length needs
Walk walk_prp(const HostView& host, uint64_t prp1, uint64_t prp2, uint64_t length, bool check_offsets = true);
// The first descriptor is dptr1 (address) and dptr2 (length, then the identifier in bits 63:56)
Walk walk_sgl(const HostView& host, uint64_t dptr1, uint64_t dptr2, uint64_t length, bool is_read);

struct MediaRequest {
  uint8_t opcode = 0;
  bool fua = false;
  bool dealloc = false;
  bool last = false;
  bool pi = false;
  uint16_t tag = 0;
  uint16_t chunk = 0;
  uint8_t slot = 0;
  uint8_t ns = 0;
  uint64_t lba = 0;
  uint32_t nblocks = 0;
  uint32_t reftag = 0;
  uint16_t apptag = 0;
  uint16_t appmask = 0;

  void to_beats(std::array<uint32_t, 8>& words) const;
  static MediaRequest from_beats(const std::array<uint32_t, 8>& words);
  bool fields_zero_ok(const std::array<uint32_t, 8>& words) const;
};

struct Expectation {
  Status status = st::Success;
  bool dnr = false;
  bool entry_failure = false;
  bool data_moves = false;
  uint64_t stream_bytes = 0;
  Walk walk;
  std::vector<MediaRequest> media;                   // chunks in order (tag and slot left zero)
  std::map<uint64_t, std::vector<uint8_t>> blocks;   // Write: lba to data and metadata as the media keeps it
  uint32_t chunks_before_error = 0;                  // Write: chunks that may reach media before the error
  std::map<uint64_t, uint8_t> host_bytes;            // Read: address to expected byte
  std::vector<uint8_t> dsm_ranges;                   // DSM: range list as it must reach the slot
  bool media_ns_any = false;                         // broadcast Flush names no one namespace
};

class Model {
 public:
  explicit Model(const CtrlConfig& config) : config_(config) {}

  const CtrlConfig& config() const { return config_; }
  CtrlConfig& config() { return config_; }

  // Entry checks in the order of the specification; cid_conflict is the caller's knowledge of CIDs in flight
  Status check_entry(const Command& command, bool cid_conflict) const;

  // Host stream bytes of a Read or Write
  uint64_t stream_bytes(const Command& command) const;

  Expectation predict(const Command& command, bool cid_conflict, const HostView& host,
                      const MediaView& media) const;

  // PI of one block as the controller inserts it
  static std::array<uint8_t, 8> make_pi(const uint8_t* data, uint32_t length, uint16_t apptag, uint32_t reftag);
  // PI check of one block; returns the error or success
  static Status check_pi(const NsFormat& format, const uint8_t* data, const uint8_t* pi, uint8_t prinfo,
                         uint16_t apptag, uint16_t appmask, uint32_t reftag);
  static uint32_t block_reftag(const NsFormat& format, uint32_t ilbrt, uint32_t index);

 private:
  CtrlConfig config_;
};

// Completion entry fields
struct Completion {
  uint32_t dw0 = 0;
  uint16_t sqhd = 0;
  uint16_t sqid = 0;
  uint16_t cid = 0;
  bool phase = false;
  Status status;
  bool more = false;
  bool dnr = false;

  static Completion decode(const uint8_t entry[16]);
  void encode(uint8_t entry[16]) const;
};

}  // namespace kh

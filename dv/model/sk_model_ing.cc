// Skive-IPsec ingress reference model

#include "sk_model_ing.h"

#include <openssl/evp.h>

#include <array>
#include <bitset>
#include <cstdint>
#include <cstring>
#include <deque>
#include <vector>

#include "sk_model.h"
#include "sk_model_cbc.h"
#include "sk_model_gcm.h"

namespace {

// Sizes and limits
constexpr int kSaCount = 4096;
constexpr int kContextBytes = 512;
constexpr int kArrayBytes = 10240;
constexpr int kMaxPacket = 9216;
constexpr int kWindow = 1024;
constexpr size_t kHistory = 128;
constexpr int kTableSets = 1024;
constexpr int kTableWays = 4;
constexpr int kDefaultUdpPort = 4500;
constexpr int kInfoWords = 10;
constexpr int kEspHeader = 8;
constexpr int kGcmIv = 8;
constexpr int kIcv = 16;

// Context offsets
constexpr int kOffFlags = 0x000;
constexpr int kOffSpi = 0x004;
constexpr int kOffSalt = 0x008;
constexpr int kOffNatAdjust = 0x00C;
constexpr int kOffHardBytes = 0x018;
constexpr int kOffSoftBytes = 0x010;
constexpr int kOffSoftPkts = 0x020;
constexpr int kOffHardPkts = 0x028;
constexpr int kOffKey = 0x040;
constexpr int kOffHmacKey = 0x060;
constexpr int kOffSeq = 0x0C0;
constexpr int kOffLease = 0x0C8;
constexpr int kOffBytes = 0x0D0;
constexpr int kOffPkts = 0x0D8;
constexpr int kOffState = 0x0E0;
constexpr int kOffStateEnd = 0x100;
constexpr int kOffWindow = 0x100;

// Context flags
constexpr uint32_t kFlagValid = 1u << 0;
constexpr uint32_t kFlagIngress = 1u << 1;
constexpr uint32_t kFlagCbc = 1u << 2;
constexpr uint32_t kFlagKey256 = 1u << 3;
constexpr uint32_t kFlagTunnel = 1u << 4;
constexpr uint32_t kFlagUdp = 1u << 6;
constexpr uint32_t kFlagEsn = 1u << 7;

// STATE bits
constexpr uint32_t kStateCheckedOut = 1u << 0;
constexpr uint32_t kStateSoftExpired = 1u << 1;
constexpr uint32_t kStateHardExpired = 1u << 2;

// Flush command status
constexpr int kFlushDone = 0x00;
constexpr int kFlushBadOp = 0x01;
constexpr int kFlushFaulted = 0x04;

// Dispositions, record types and reasons
constexpr int kStatusDrop = 0;
constexpr int kStatusProcessed = 1;
constexpr int kStatusBypass = 2;
constexpr int kStatusException = 3;
constexpr int kCounterBuild = 1;
constexpr int kRecordDrop = 1;
constexpr int kRecordException = 2;
constexpr int kReasonMalformed = 0x01;
constexpr int kReasonOversize = 0x02;
constexpr int kReasonFragment = 0x03;
constexpr int kReasonOptions = 0x04;
constexpr int kReasonExtension = 0x05;
constexpr int kReasonNoSa = 0x06;
constexpr int kReasonNotValid = 0x07;
constexpr int kReasonNotInstalled = 0x08;
constexpr int kReasonFaulted = 0x09;
constexpr int kReasonHardLifetime = 0x0B;
constexpr int kReasonReplay = 0x0C;
constexpr int kReasonBelowWindow = 0x0D;
constexpr int kReasonIcv = 0x0E;
constexpr int kReasonPad = 0x0F;
constexpr int kReasonNextHeader = 0x10;
constexpr int kReasonInnerLength = 0x11;
constexpr int kReasonDummy = 0x12;
constexpr int kReasonEcn = 0x14;

// Event types
constexpr int kEventSoft = 1;
constexpr int kEventHard = 2;
constexpr int kEventFault = 3;

// Command status
constexpr int kCmdDone = 0x00;
constexpr int kCmdSetFull = 0x02;
constexpr int kCmdNotFound = 0x03;
constexpr int kCmdExists = 0x05;

// Protocol numbers and ECN codepoints
constexpr uint8_t kProtoIpv4 = 4;
constexpr uint8_t kProtoTcp = 6;
constexpr uint8_t kProtoUdp = 17;
constexpr uint8_t kProtoIpv6 = 41;
constexpr uint8_t kProtoEsp = 50;
constexpr uint8_t kProtoDummy = 59;
constexpr uint8_t kEcnNotEct = 0;
constexpr uint8_t kEcnEct1 = 1;
constexpr uint8_t kEcnEct0 = 2;
constexpr uint8_t kEcnCe = 3;

using Window = std::bitset<kWindow>;

// Window state before one commit
struct Snapshot {
  uint64_t top = 0;
  Window window;
};

struct IngSa {
  bool installed = false;
  bool faulted = false;
  bool cached = false;
  std::array<uint8_t, kContextBytes> image{};

  // Copy held by the cache, valid while cached
  uint32_t flags = 0;
  uint64_t top = 0;
  uint64_t bytes = 0;
  uint64_t pkts = 0;
  uint32_t state = 0;
  Window window;
  std::deque<Snapshot> history;
};

struct TableWay {
  bool valid = false;
  uint32_t spi = 0;
  int lai = 0;
  int sa = 0;
};

struct IngModel {
  int udp_port = kDefaultUdpPort;
  std::vector<IngSa> sa = std::vector<IngSa>(kSaCount);
  std::vector<std::array<TableWay, kTableWays>> table =
      std::vector<std::array<TableWay, kTableWays>>(kTableSets);
};

IngModel g_ing;

uint16_t get_be16(const uint8_t* p) {
  return static_cast<uint16_t>((p[0] << 8) | p[1]);
}

uint32_t get_be32(const uint8_t* p) {
  return (static_cast<uint32_t>(p[0]) << 24) |
         (static_cast<uint32_t>(p[1]) << 16) |
         (static_cast<uint32_t>(p[2]) << 8) | p[3];
}

void put_be16(uint8_t* p, uint32_t v) {
  p[0] = static_cast<uint8_t>(v >> 8);
  p[1] = static_cast<uint8_t>(v);
}

void put_be32(uint8_t* p, uint32_t v) {
  for (int i = 0; i < 4; i++) p[i] = static_cast<uint8_t>(v >> (24 - 8 * i));
}

uint64_t get_le(const uint8_t* p, int size) {
  uint64_t v = 0;
  for (int i = size - 1; i >= 0; i--) v = (v << 8) | p[i];
  return v;
}

void put_le(uint8_t* p, int size, uint64_t v) {
  for (int i = 0; i < size; i++) p[i] = static_cast<uint8_t>(v >> (8 * i));
}

uint32_t ones_sum(const uint8_t* p, size_t len, uint32_t sum) {
  for (size_t i = 0; i + 1 < len; i += 2) sum += get_be16(p + i);
  if (len & 1) sum += static_cast<uint32_t>(p[len - 1]) << 8;
  return sum;
}

uint16_t ones_fold(uint32_t sum) {
  while (sum >> 16) sum = (sum & 0xFFFF) + (sum >> 16);
  return static_cast<uint16_t>(sum);
}

uint16_t ones_add(uint16_t a, uint16_t b) {
  return ones_fold(static_cast<uint32_t>(a) + b);
}

void ipv4_checksum(uint8_t* header) {
  header[10] = 0;
  header[11] = 0;
  put_be16(header + 10, static_cast<uint16_t>(~ones_fold(ones_sum(header, 20, 0))));
}

unsigned long long make_record(int type, int reason, int sa, int ordinal,
                               int len) {
  return (static_cast<unsigned long long>(type & 0xF) << 60) |
         (static_cast<unsigned long long>(reason & 0xFF) << 52) |
         (static_cast<unsigned long long>(sa & 0xFFF) << 40) |
         (static_cast<unsigned long long>(ordinal & 0xFFFF) << 24) |
         (static_cast<unsigned long long>(len & 0x3FFF) << 10);
}

unsigned long long make_event(int type, int sa, int info) {
  return (static_cast<unsigned long long>(type & 0xFF) << 56) |
         (static_cast<unsigned long long>(sa & 0xFFF) << 40) |
         static_cast<unsigned long long>(info & 0xFFFFFF);
}

bool is_extension_header(uint8_t next) {
  switch (next) {
    case 0:
    case 43:
    case 44:
    case 51:
    case 60:
    case 135:
    case 139:
    case 140:
    case 253:
    case 254:
      return true;
    default:
      return false;
  }
}

bool sa_in_range(int sa) { return sa >= 0 && sa < kSaCount; }

// Return the parser's reason, or 0 when classification follows
int parse_reason(const uint8_t* pkt, int len) {
  if (len > kMaxPacket) return kReasonOversize;

  int version = pkt[0] >> 4;
  if (version == 4) {
    int ihl = pkt[0] & 0xF;
    if (len < 20 || ihl < 5 || get_be16(pkt + 2) != len) {
      return kReasonMalformed;
    }
    if (get_be16(pkt + 6) & 0x3FFF) return kReasonFragment;
    if (ihl > 5) return kReasonOptions;
    return 0;
  }
  if (version == 6) {
    if (len < 40 || get_be16(pkt + 4) + 40 != len) return kReasonMalformed;
    if (is_extension_header(pkt[6])) return kReasonExtension;
    return 0;
  }
  return kReasonMalformed;
}

uint8_t traffic_class(const uint8_t* header) {
  if ((header[0] >> 4) == 6) {
    return static_cast<uint8_t>(((header[0] & 0xF) << 4) | (header[1] >> 4));
  }
  return header[1];
}

void set_ecn(uint8_t* header, uint8_t ecn) {
  if ((header[0] >> 4) == 6) {
    header[1] = static_cast<uint8_t>((header[1] & 0xCF) | (ecn << 4));
    return;
  }

  // Update the IPv4 checksum incrementally (RFC 1624 equation 3)
  uint16_t old_word = get_be16(header);
  header[1] = static_cast<uint8_t>((header[1] & 0xFC) | ecn);
  uint16_t new_word = get_be16(header);
  uint16_t check = get_be16(header + 10);
  uint16_t sum = ones_add(ones_add(static_cast<uint16_t>(~check),
                                   static_cast<uint16_t>(~old_word)),
                          new_word);
  put_be16(header + 10, static_cast<uint16_t>(~sum));
}

int table_set(uint32_t spi, int lai) {
  uint32_t high = ((spi >> 30) << 8) | (static_cast<uint32_t>(lai) & 0xFF);
  return static_cast<int>(((spi & 0x3FF) ^ ((spi >> 10) & 0x3FF) ^
                           ((spi >> 20) & 0x3FF) ^ high) &
                          0x3FF);
}

TableWay* table_find(uint32_t spi, int lai) {
  for (TableWay& way : g_ing.table[table_set(spi, lai)]) {
    if (way.valid && way.spi == spi && way.lai == (lai & 0xFF)) return &way;
  }
  return nullptr;
}

Window window_from_image(const uint8_t* image) {
  Window window;
  for (int j = 0; j < kWindow; j++) {
    if ((image[kOffWindow + j / 8] >> (j % 8)) & 1) window.set(j);
  }
  return window;
}

void window_to_image(const Window& window, uint8_t* image) {
  std::memset(image + kOffWindow, 0, kWindow / 8);
  for (int j = 0; j < kWindow; j++) {
    if (window.test(j)) image[kOffWindow + j / 8] |= static_cast<uint8_t>(1 << (j % 8));
  }
}

// Load the host image into the cache and write CHECKED_OUT. Returns the
// drop reason when the context cannot be used.
int fetch(IngSa& sa, int index, int* nevt, unsigned long long* evt) {
  uint8_t* image = sa.image.data();
  uint32_t flags = static_cast<uint32_t>(get_le(image + kOffFlags, 4));
  if (!(flags & kFlagValid) || !(flags & kFlagIngress)) return kReasonNotValid;

  // A window older than what a cache may have accepted faults the SA
  uint32_t state = static_cast<uint32_t>(get_le(image + kOffState, 4));
  if (state & kStateCheckedOut) {
    sa.installed = false;
    sa.faulted = true;
    evt[(*nevt)++] = make_event(kEventFault, index, 0);
    return kReasonFaulted;
  }

  sa.flags = flags;
  sa.top = get_le(image + kOffSeq, 8);
  sa.bytes = get_le(image + kOffBytes, 8);
  sa.pkts = get_le(image + kOffPkts, 8);
  sa.state = state | kStateCheckedOut;
  sa.window = window_from_image(image);
  sa.history.clear();
  sa.cached = true;
  put_le(image + kOffState, 4, sa.state);
  return 0;
}

// Copy the cached state into the host image, as the eviction write does
void write_back(IngSa& sa) {
  uint8_t* image = sa.image.data();
  put_le(image + kOffSeq, 8, sa.top);
  put_le(image + kOffBytes, 8, sa.bytes);
  put_le(image + kOffPkts, 8, sa.pkts);
  put_le(image + kOffState, 4, sa.state & ~kStateCheckedOut);
  std::memset(image + kOffState + 4, 0, kOffStateEnd - kOffState - 4);
  window_to_image(sa.window, image);
  sa.history.clear();
  sa.cached = false;
}

bool limit_reached(uint64_t count, uint64_t limit) {
  return limit != 0 && count >= limit;
}

// Infer the 64-bit number (RFC 4303 Appendix A). Returns false when the
// high half falls outside 0 to 2^32 - 1.
bool infer_number(uint64_t top, uint32_t low, bool esn, uint64_t* number) {
  if (!esn) {
    *number = low;
    return true;
  }
  uint64_t top_high = top >> 32;
  uint32_t top_low = static_cast<uint32_t>(top);
  uint32_t floor = top_low - static_cast<uint32_t>(kWindow - 1);
  uint64_t high = top_high;
  if (top_low >= static_cast<uint32_t>(kWindow - 1)) {
    if (low < floor) {
      if (top_high == 0xFFFFFFFFull) return false;
      high = top_high + 1;
    }
  } else if (low >= floor) {
    if (top_high == 0) return false;
    high = top_high - 1;
  }
  *number = (high << 32) | low;
  return true;
}

// Window verdict for a number against one window state
int window_reason(uint64_t top, const Window& window, uint64_t number,
                  bool valid) {
  if (!valid || number == 0) return kReasonBelowWindow;
  if (number <= top) {
    uint64_t offset = top - number;
    if (offset > static_cast<uint64_t>(kWindow - 1)) return kReasonBelowWindow;
    if (window.test(static_cast<size_t>(offset))) return kReasonReplay;
  }
  return 0;
}

void commit(IngSa& sa, uint64_t number) {
  sa.history.push_back(Snapshot{sa.top, sa.window});
  if (sa.history.size() > kHistory) sa.history.pop_front();
  if (number > sa.top) {
    uint64_t shift = number - sa.top;
    if (shift >= static_cast<uint64_t>(kWindow)) sa.window.reset();
    else sa.window <<= static_cast<size_t>(shift);
    sa.top = number;
  }
  sa.window.set(static_cast<size_t>(sa.top - number));
}

// Locate the ESP header, or return -1 for bypass
int esp_offset(const uint8_t* pkt, int len, int header, uint8_t proto,
               bool* udp) {
  *udp = false;
  if (proto == kProtoEsp) return header;
  if (proto != kProtoUdp || len < header + 12) return -1;
  if (get_be16(pkt + header + 2) != g_ing.udp_port) return -1;
  const uint8_t* marker = pkt + header + 8;
  if (marker[0] == 0 && marker[1] == 0 && marker[2] == 0 && marker[3] == 0) {
    return -1;
  }
  *udp = true;
  return header + 8;
}

// AES-GCM open. Writes the plaintext even when the tag fails.
bool gcm_open(const uint8_t* key, size_t key_len, const uint8_t nonce[12],
              const uint8_t* aad, size_t aad_len, const uint8_t* text,
              size_t text_len, const uint8_t tag[16], uint8_t* plain) {
  const EVP_CIPHER* cipher =
      key_len == 32 ? EVP_aes_256_gcm() : EVP_aes_128_gcm();
  EVP_CIPHER_CTX* ctx = EVP_CIPHER_CTX_new();
  if (ctx == nullptr) return false;

  int out_len = 0;
  uint8_t tag_copy[16];
  std::memcpy(tag_copy, tag, 16);
  bool ok = EVP_DecryptInit_ex(ctx, cipher, nullptr, nullptr, nullptr) == 1;
  ok = ok && EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_SET_IVLEN, 12, nullptr) == 1;
  ok = ok && EVP_DecryptInit_ex(ctx, nullptr, nullptr, key, nonce) == 1;

  // Feed AAD, then text
  if (ok && aad_len > 0) {
    ok = EVP_DecryptUpdate(ctx, nullptr, &out_len, aad,
                           static_cast<int>(aad_len)) == 1;
  }
  if (ok && text_len > 0) {
    ok = EVP_DecryptUpdate(ctx, plain, &out_len, text,
                           static_cast<int>(text_len)) == 1;
  }

  // Check the tag
  ok = ok && EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_SET_TAG, 16, tag_copy) == 1;
  ok = ok && EVP_DecryptFinal_ex(ctx, plain + text_len, &out_len) == 1;
  EVP_CIPHER_CTX_free(ctx);
  return ok;
}

void build_nonce_aad(const uint8_t* image, const uint8_t* esp, uint64_t number,
                     bool esn, uint8_t nonce[12], uint8_t aad[12],
                     size_t* aad_len) {
  std::memcpy(nonce, image + kOffSalt, 4);
  std::memcpy(nonce + 4, esp + 8, 8);
  std::memcpy(aad, esp, 4);
  if (esn) {
    put_be32(aad + 4, static_cast<uint32_t>(number >> 32));
    std::memcpy(aad + 8, esp + 4, 4);
    *aad_len = 12;
  } else {
    std::memcpy(aad + 4, esp + 4, 4);
    *aad_len = 8;
  }
}

// Trailer and inner checks on the decrypted text, in the order of the
// specification. Sets payload_len and next.
int text_reason(const std::vector<uint8_t>& text, bool tunnel,
                uint8_t outer_ecn, int* payload_len, uint8_t* next) {
  int text_len = static_cast<int>(text.size());
  int pad = text[text_len - 2];
  *next = text[text_len - 1];
  *payload_len = text_len - 2 - pad;
  if (pad + 2 > text_len) return kReasonPad;
  for (int i = 0; i < pad; i++) {
    if (text[*payload_len + i] != i + 1) return kReasonPad;
  }

  bool tunnel_next = *next == kProtoIpv4 || *next == kProtoIpv6;
  if (tunnel && !tunnel_next && *next != kProtoDummy) return kReasonNextHeader;
  if (!tunnel && tunnel_next) return kReasonNextHeader;
  if (*next == kProtoDummy || !tunnel) return 0;

  // Inner header against the next header
  const uint8_t* inner = text.data();
  int fixed = *next == kProtoIpv4 ? 20 : 40;
  int version = *next == kProtoIpv4 ? 4 : 6;
  if (*payload_len < fixed || (inner[0] >> 4) != version) {
    return kReasonInnerLength;
  }
  int stated = version == 4 ? get_be16(inner + 2) : get_be16(inner + 4) + 40;
  if (stated != *payload_len) return kReasonInnerLength;

  // CE on a transport that cannot carry it (RFC 6040 section 4.2)
  if (outer_ecn == kEcnCe && (traffic_class(inner) & 3) == kEcnNotEct) {
    return kReasonEcn;
  }
  return 0;
}

// Build the delivered packet from the decrypted payload
int build_output(const IngSa& sa, const uint8_t* pkt, int header, bool udp,
                 uint8_t outer_ecn, const uint8_t* payload, int payload_len,
                 uint8_t next, uint8_t* out) {
  if (sa.flags & kFlagTunnel) {
    std::memcpy(out, payload, payload_len);

    // Combine ECN as in RFC 6040 normal mode
    uint8_t inner_ecn = traffic_class(out) & 3;
    uint8_t ecn = inner_ecn;
    if (outer_ecn == kEcnCe) ecn = kEcnCe;
    else if (outer_ecn == kEcnEct1 && inner_ecn == kEcnEct0) ecn = kEcnEct1;
    if (ecn != inner_ecn) set_ecn(out, ecn);
    return payload_len;
  }

  // Transport: the outer header with protocol and lengths rewritten
  std::memcpy(out, pkt, header);
  std::memcpy(out + header, payload, payload_len);
  if (header == 40) {
    put_be16(out + 4, payload_len);
    out[6] = next;
  } else {
    put_be16(out + 2, 20 + payload_len);
    out[9] = next;
    ipv4_checksum(out);
  }

  // Apply the NAT checksum adjustment (RFC 3948 section 3.1.2)
  if (udp) {
    uint16_t adjust = static_cast<uint16_t>(get_le(sa.image.data() + kOffNatAdjust, 2));
    uint8_t* upper = out + header;
    int field = -1;
    if (next == kProtoTcp && payload_len >= 18) field = 16;
    if (next == kProtoUdp && payload_len >= 8 && get_be16(upper + 6) != 0) field = 6;
    if (field >= 0) put_be16(upper + field, ones_add(get_be16(upper + field), adjust));
  }
  return header + payload_len;
}

// Outcome of one ESP packet against one window state
struct Evaluation {
  int reason = 0;
  bool after_crypto = false;
  bool valid = false;
  uint64_t number = 0;
  bool icv_ok = false;
  uint8_t next = 0;
  int payload_len = 0;
  std::vector<uint8_t> text;
};

// Check the ICV and decrypt with the SA's cipher. text_len is the length of
// the ciphertext, which follows the ESP header and IV.
bool open_text(const IngSa& sa, const uint8_t* esp_header, int text_len,
               uint64_t number, std::vector<uint8_t>* text) {
  const uint8_t* image = sa.image.data();
  bool esn = sa.flags & kFlagEsn;
  size_t key_len = (sa.flags & kFlagKey256) ? 32 : 16;
  text->assign(static_cast<size_t>(text_len) + kIcv, 0);

  if (sa.flags & kFlagCbc) {
    const uint8_t* cipher = esp_header + kEspHeader + skm::kCbcIvLen;
    bool icv_ok = false;
    bool ok = skm::cbc_decap(image + kOffKey, key_len, image + kOffHmacKey,
                             get_be32(esp_header), number, esn,
                             esp_header + kEspHeader, cipher,
                             static_cast<size_t>(text_len), cipher + text_len,
                             text->data(), &icv_ok);
    text->resize(static_cast<size_t>(text_len));
    return ok && icv_ok;
  }

  uint8_t nonce[12];
  uint8_t aad[12];
  size_t aad_len = 0;
  const uint8_t* cipher = esp_header + kEspHeader + kGcmIv;
  build_nonce_aad(image, esp_header, number, esn, nonce, aad, &aad_len);
  bool ok = gcm_open(image + kOffKey, key_len, nonce, aad, aad_len, cipher,
                     text_len, cipher + text_len, text->data());
  text->resize(static_cast<size_t>(text_len));
  return ok;
}

// Judge the packet as dispatch would with the window at top and window, and
// the commit against the SA's current window
Evaluation evaluate(const IngSa& sa, uint64_t top, const Window& window,
                    const uint8_t* pkt, int esp, int text_len,
                    const Evaluation* known) {
  Evaluation result;
  const uint8_t* esp_header = pkt + esp;
  bool esn = sa.flags & kFlagEsn;
  result.valid = infer_number(top, get_be32(esp_header + 4), esn, &result.number);
  int window_check = window_reason(top, window, result.number, result.valid);
  if (!result.valid) {
    result.reason = window_check;
    return result;
  }

  // Decrypt and check the ICV, unless this number was tried already
  if (known != nullptr && known->valid && known->number == result.number) {
    result.icv_ok = known->icv_ok;
    result.text = known->text;
  } else {
    result.icv_ok = open_text(sa, esp_header, text_len, result.number, &result.text);
  }

  // Check the trailer and the inner header
  int check = kReasonIcv;
  if (result.icv_ok) {
    uint8_t outer_ecn = traffic_class(pkt) & 3;
    check = text_reason(result.text, (sa.flags & kFlagTunnel) != 0, outer_ecn,
                        &result.payload_len, &result.next);
  }
  if (window_check != 0) {
    result.reason = window_check;
  } else if (check != 0) {
    result.reason = check;
    result.after_crypto = true;
  } else if (window_reason(sa.top, sa.window, result.number, true) != 0) {
    result.reason = kReasonReplay;
    result.after_crypto = true;
  }
  return result;
}

// AES-CBC encryption of whole blocks with the given IV, for the peer side
bool cbc_encrypt(const uint8_t* key, size_t key_len, const uint8_t* iv,
                 const uint8_t* text, size_t len, uint8_t* out) {
  const EVP_CIPHER* cipher =
      key_len == 32 ? EVP_aes_256_cbc() : EVP_aes_128_cbc();
  EVP_CIPHER_CTX* ctx = EVP_CIPHER_CTX_new();
  if (ctx == nullptr) return false;

  int out_len = 0;
  int final_len = 0;
  bool ok = EVP_EncryptInit_ex(ctx, cipher, nullptr, key, iv) == 1;
  ok = ok && EVP_CIPHER_CTX_set_padding(ctx, 0) == 1;
  ok = ok && EVP_EncryptUpdate(ctx, out, &out_len, text,
                               static_cast<int>(len)) == 1;
  ok = ok && EVP_EncryptFinal_ex(ctx, out + out_len, &final_len) == 1;
  ok = ok && static_cast<size_t>(out_len + final_len) == len;
  EVP_CIPHER_CTX_free(ctx);
  return ok;
}

}  // namespace

extern "C" {

void skm_ing_init(void) {
  g_ing = IngModel();
  skm_count_reset(kCounterBuild);
}

void skm_ing_reset(void) {
  for (IngSa& sa : g_ing.sa) {
    sa.installed = false;
    sa.faulted = false;
    sa.cached = false;
  }
  for (auto& set : g_ing.table) {
    for (TableWay& way : set) way.valid = false;
  }
  g_ing.udp_port = kDefaultUdpPort;
  skm_count_reset(kCounterBuild);
}

void skm_ing_set_udp_port(int port) { g_ing.udp_port = port & 0xFFFF; }

void skm_ing_ctx_sync(int sa, const unsigned char* ctx) {
  if (!sa_in_range(sa)) return;
  std::memcpy(g_ing.sa[sa].image.data(), ctx, kContextBytes);
}

void skm_ing_install(int sa) {
  if (!sa_in_range(sa)) return;
  IngSa& state = g_ing.sa[sa];
  state.installed = true;
  state.faulted = false;
  state.cached = false;
}

void skm_ing_uninstall(int sa) {
  if (!sa_in_range(sa)) return;
  IngSa& state = g_ing.sa[sa];
  state.installed = false;
  if (state.cached) write_back(state);
}

void skm_ing_fault(int sa) {
  if (!sa_in_range(sa)) return;
  IngSa& state = g_ing.sa[sa];
  state.installed = false;
  state.faulted = true;
  state.cached = false;
}

int skm_ing_lkp_set(int spi, int lai) {
  return table_set(static_cast<uint32_t>(spi), lai);
}

int skm_ing_lkp_insert(int spi, int lai, int sa) {
  uint32_t key = static_cast<uint32_t>(spi);
  if (table_find(key, lai) != nullptr) return kCmdExists;
  for (TableWay& way : g_ing.table[table_set(key, lai)]) {
    if (way.valid) continue;
    way.valid = true;
    way.spi = key;
    way.lai = lai & 0xFF;
    way.sa = sa & 0xFFF;
    return kCmdDone;
  }
  return kCmdSetFull;
}

int skm_ing_lkp_delete(int spi, int lai) {
  TableWay* way = table_find(static_cast<uint32_t>(spi), lai);
  if (way == nullptr) return kCmdNotFound;
  way->valid = false;
  return kCmdDone;
}

int skm_ing_lkp_find(int spi, int lai) {
  TableWay* way = table_find(static_cast<uint32_t>(spi), lai);
  return way == nullptr ? -1 : way->sa;
}

static int predict_ingress(int lai, int ordinal, const unsigned char* pkt,
                           int len, int lookup, int racing, unsigned char* out,
                           int* out_len, unsigned long long* rec,
                           unsigned long long* seq, int* info, int* nevt,
                           unsigned long long* evt) {
  *out_len = 0;
  *rec = 0;
  *seq = 0;
  *nevt = 0;
  for (int i = 0; i < kInfoWords; i++) info[i] = 0;
  info[0] = -1;
  info[3] = -1;
  info[6] = -1;
  if (len < 1) return -1;

  // Apply the parser checks
  int reason = parse_reason(pkt, len);
  if (reason == kReasonOversize || reason == kReasonMalformed) {
    int record_len = len > kMaxPacket ? kMaxPacket : len;
    *rec = make_record(kRecordDrop, reason, 0, ordinal, record_len);
    return kStatusDrop;
  }
  if (reason != 0) {
    std::memcpy(out, pkt, len);
    *out_len = len;
    *rec = make_record(kRecordException, reason, 0, ordinal, len);
    return kStatusException;
  }

  // Classify
  bool outer_v6 = (pkt[0] >> 4) == 6;
  int header = outer_v6 ? 40 : 20;
  uint8_t proto = outer_v6 ? pkt[6] : pkt[9];
  bool udp = false;
  int esp = esp_offset(pkt, len, header, proto, &udp);
  if (esp < 0) {
    std::memcpy(out, pkt, len);
    *out_len = len;
    info[4] = 1;
    return kStatusBypass;
  }
  info[4] = 2;
  info[5] = udp ? 1 : 0;

  // Reject ESP framing that cannot hold a trailer
  int text_len = len - esp - kEspHeader - kGcmIv - kIcv;
  bool bad_udp = udp && get_be16(pkt + header + 4) != len - header;
  if (bad_udp || text_len < 4 || text_len % 4 != 0) {
    *rec = make_record(kRecordDrop, kReasonMalformed, 0, ordinal, len);
    return kStatusDrop;
  }

  // Look the key up
  uint32_t spi = get_be32(pkt + esp);
  int index = lookup;
  if (lookup == -1) index = skm_ing_lkp_find(static_cast<int>(spi), lai);
  if (!sa_in_range(index)) {
    *rec = make_record(kRecordDrop, kReasonNoSa, 0, ordinal, len);
    return kStatusDrop;
  }
  info[0] = index;

  // Apply the SA checks in order
  IngSa& sa = g_ing.sa[index];
  if (sa.faulted) reason = kReasonFaulted;
  if (reason == 0 && !sa.installed) reason = kReasonNotInstalled;
  if (reason == 0 && !sa.cached) reason = fetch(sa, index, nevt, evt);
  uint32_t flags = sa.cached ? sa.flags
                             : static_cast<uint32_t>(get_le(sa.image.data() + kOffFlags, 4));
  if (flags & kFlagCbc) info[7] = 1;

  // A CBC SA takes the 16-byte IV and whole blocks in place of the cipher check
  if (reason == 0 && (sa.flags & kFlagCbc)) {
    text_len = len - esp - kEspHeader - static_cast<int>(skm::kCbcIvLen) - kIcv;
    int block = static_cast<int>(skm::kCbcBlock);
    if (text_len < block || text_len % block != 0) reason = kReasonMalformed;
  }
  if (reason == 0) {
    const uint8_t* image = sa.image.data();
    bool hard = limit_reached(sa.bytes, get_le(image + kOffHardBytes, 8)) ||
                limit_reached(sa.pkts, get_le(image + kOffHardPkts, 8));
    if (hard) {
      if (!(sa.state & kStateHardExpired)) {
        evt[(*nevt)++] = make_event(kEventHard, index, 0);
        sa.state |= kStateHardExpired;
      }
      reason = kReasonHardLifetime;
    }
  }
  if (reason != 0) {
    *rec = make_record(kRecordDrop, reason, index, ordinal, len);
    info[8] = 1 << reason;
    return kStatusDrop;
  }

  // Judge the packet against the window as it is now
  const uint8_t* image = sa.image.data();
  Evaluation now = evaluate(sa, sa.top, sa.window, pkt, esp, text_len, nullptr);
  if (now.valid) {
    *seq = now.number;
    info[3] = now.icv_ok ? 1 : 0;
  }
  if (now.icv_ok) info[6] = now.next;

  // Collect the reasons that dispatch before racing commits could give
  size_t older = racing < 0 ? 0 : static_cast<size_t>(racing);
  if (older > sa.history.size()) older = sa.history.size();
  for (size_t k = 1; k <= older; k++) {
    const Snapshot& past = sa.history[sa.history.size() - k];
    Evaluation then = evaluate(sa, past.top, past.window, pkt, esp, text_len, &now);
    if (then.reason == 0) continue;
    if (then.reason != now.reason) info[1] |= 1 << then.reason;
    info[then.after_crypto ? 9 : 8] |= 1 << then.reason;
  }
  if (now.reason != 0) {
    *rec = make_record(kRecordDrop, now.reason, index, ordinal, len);
    info[now.after_crypto ? 9 : 8] |= 1 << now.reason;
    return kStatusDrop;
  }
  uint64_t number = now.number;
  uint8_t next = now.next;
  int payload_len = now.payload_len;
  const std::vector<uint8_t>& text = now.text;
  uint8_t outer_ecn = traffic_class(pkt) & 3;

  // Commit, count and check the soft limits
  commit(sa, number);
  info[2] = 1;
  sa.bytes += static_cast<uint64_t>(len);
  sa.pkts += 1;
  bool soft = limit_reached(sa.bytes, get_le(image + kOffSoftBytes, 8)) ||
              limit_reached(sa.pkts, get_le(image + kOffSoftPkts, 8));
  if (soft && !(sa.state & kStateSoftExpired)) {
    evt[(*nevt)++] = make_event(kEventSoft, index, 0);
    sa.state |= kStateSoftExpired;
  }

  if (next == kProtoDummy) {
    *rec = make_record(kRecordDrop, kReasonDummy, index, ordinal, len);
    info[9] |= 1 << kReasonDummy;
    return kStatusDrop;
  }
  *out_len = build_output(sa, pkt, header, udp, outer_ecn, text.data(),
                          payload_len, next, out);
  return kStatusProcessed;
}

int skm_ing_packet(int lai, int ordinal, const unsigned char* pkt, int len,
                   int lookup, int racing, unsigned char* out, int* out_len,
                   unsigned long long* rec, unsigned long long* seq, int* info,
                   int* nevt, unsigned long long* evt) {
  int status = predict_ingress(lai, ordinal, pkt, len, lookup, racing, out,
                               out_len, rec, seq, info, nevt, evt);
  if (status >= 0) {
    skm_count_packet(kCounterBuild, len, status, *out_len, *rec);
  }
  return status;
}

unsigned long long skm_ing_top(int sa) {
  if (!sa_in_range(sa)) return 0;
  const IngSa& state = g_ing.sa[sa];
  if (state.cached) return state.top;
  return get_le(state.image.data() + kOffSeq, 8);
}

int skm_ing_window_bit(int sa, unsigned long long number) {
  if (!sa_in_range(sa)) return 0;
  const IngSa& state = g_ing.sa[sa];
  uint64_t top = skm_ing_top(sa);
  if (number > top || top - number >= static_cast<uint64_t>(kWindow)) return 0;
  size_t offset = static_cast<size_t>(top - number);
  if (state.cached) return state.window.test(offset) ? 1 : 0;
  return window_from_image(state.image.data()).test(offset) ? 1 : 0;
}

void skm_ing_ctx_image(int sa, unsigned char* ctx) {
  if (!sa_in_range(sa)) return;
  IngSa copy = g_ing.sa[sa];
  if (copy.cached) write_back(copy);
  std::memcpy(ctx, copy.image.data(), kContextBytes);
}

int skm_ing_ctx_compare(int sa, const unsigned char* ctx) {
  if (!sa_in_range(sa)) return 0;
  unsigned char expected[kContextBytes];
  skm_ing_ctx_image(sa, expected);
  for (int i = 0; i < kContextBytes; i++) {
    if (i >= kOffLease && i < kOffLease + 8) continue;
    if (ctx[i] != expected[i]) return i;
  }
  return -1;
}

int skm_ing_encap(const unsigned char* ctx, const unsigned char* inner,
                  int inner_len, unsigned long long seq, const unsigned char* iv,
                  const unsigned char* outer, const int* opts,
                  unsigned char* out) {
  uint32_t flags = static_cast<uint32_t>(get_le(ctx + kOffFlags, 4));
  bool tunnel = flags & kFlagTunnel;
  bool udp = flags & kFlagUdp;
  bool esn = flags & kFlagEsn;
  bool cbc = flags & kFlagCbc;
  int align = cbc ? static_cast<int>(skm::kCbcBlock) : 4;
  int iv_len = cbc ? static_cast<int>(skm::kCbcIvLen) : kGcmIv;

  // Split off the header in transport mode
  const uint8_t* header_src = tunnel ? outer : inner;
  bool outer_v6 = (header_src[0] >> 4) == 6;
  int header = outer_v6 ? 40 : 20;
  const uint8_t* payload = tunnel ? inner : inner + header;
  int payload_len = tunnel ? inner_len : inner_len - header;
  if (payload_len < 0) return -1;

  // Pick the next header and the pad
  int next = opts[0];
  if (next < 0) {
    if (tunnel) next = (inner_len > 0 && (inner[0] >> 4) == 6) ? kProtoIpv6 : kProtoIpv4;
    else next = outer_v6 ? inner[6] : inner[9];
  }
  int pad = opts[1] >= 0 ? opts[1] : (align - (payload_len + 2) % align) % align;
  int text_len = payload_len + pad + 2;
  int esp_len = kEspHeader + iv_len + text_len + kIcv;
  int total = header + (udp ? 8 : 0) + esp_len;
  if (total > kArrayBytes || pad > 255) return -1;
  if (cbc && text_len % align != 0) return -1;

  // Build the text
  std::vector<uint8_t> text(payload, payload + payload_len);
  for (int i = 1; i <= pad; i++) text.push_back(static_cast<uint8_t>(i));
  if (opts[2] >= 0 && opts[2] < pad) text[payload_len + opts[2]] ^= 0x5A;
  text.push_back(static_cast<uint8_t>(opts[7] >= 0 ? opts[7] : pad));
  text.push_back(static_cast<uint8_t>(next));

  // Outer header
  std::memcpy(out, header_src, header);
  uint8_t outer_proto = udp ? kProtoUdp : kProtoEsp;
  if (outer_v6) {
    put_be16(out + 4, total - 40);
    out[6] = outer_proto;
  } else {
    out[0] = 0x45;
    put_be16(out + 2, total);
    out[9] = outer_proto;
    ipv4_checksum(out);
  }

  // ESP header and IV
  uint8_t* esp = out + header + (udp ? 8 : 0);
  uint32_t spi = static_cast<uint32_t>(get_le(ctx + kOffSpi, 4));
  put_be32(esp, spi);
  put_be32(esp + 4, static_cast<uint32_t>(seq));
  std::memcpy(esp + kEspHeader, iv, iv_len);

  // Seal, with the high half given for the AAD or the ICV
  uint64_t aad_number = seq;
  if (opts[5] >= 0) {
    aad_number = (static_cast<uint64_t>(static_cast<uint32_t>(opts[5])) << 32) |
                 (seq & 0xFFFFFFFFull);
  }
  size_t key_len = (flags & kFlagKey256) ? 32 : 16;
  uint8_t* cipher = esp + kEspHeader + iv_len;
  uint8_t tag[kIcv];
  if (cbc) {
    if (!cbc_encrypt(ctx + kOffKey, key_len, iv, text.data(), text.size(), cipher) ||
        !skm::cbc_icv(ctx + kOffHmacKey, spi, aad_number, esn, iv, cipher,
                      text.size(), tag)) {
      return -1;
    }
  } else {
    uint8_t nonce[12];
    uint8_t aad[12];
    size_t aad_len = 0;
    build_nonce_aad(ctx, esp, aad_number, esn, nonce, aad, &aad_len);
    if (!skm::gcm_seal(ctx + kOffKey, key_len, nonce, aad, aad_len, text.data(),
                       text.size(), tag)) {
      return -1;
    }
    std::memcpy(cipher, text.data(), text.size());
  }
  if (opts[6]) tag[15] ^= 0x01;
  std::memcpy(cipher + text.size(), tag, kIcv);

  // UDP header, checksummed over IPv6 only
  if (udp) {
    uint8_t* udp_header = out + header;
    int udp_len = 8 + esp_len;
    put_be16(udp_header, static_cast<uint32_t>(opts[3]));
    put_be16(udp_header + 2, static_cast<uint32_t>(opts[4]));
    put_be16(udp_header + 4, udp_len);
    udp_header[6] = 0;
    udp_header[7] = 0;
    if (outer_v6) {
      uint32_t sum = ones_sum(out + 8, 32, 0);
      sum += static_cast<uint32_t>(udp_len) + kProtoUdp;
      sum = ones_sum(udp_header, udp_len, sum);
      uint16_t check = static_cast<uint16_t>(~ones_fold(sum));
      put_be16(udp_header + 6, check == 0 ? 0xFFFF : check);
    }
  }
  return total;
}

int skm_ing_icv_ok(const unsigned char* ctx, const unsigned char* pkt,
                   int len, unsigned long long seq) {
  if (len < 40) return 0;
  bool outer_v6 = (pkt[0] >> 4) == 6;
  int header = outer_v6 ? 40 : 20;
  uint8_t proto = outer_v6 ? pkt[6] : pkt[9];
  int esp = proto == kProtoUdp ? header + 8 : header;

  // Take the cipher and lengths from the context alone
  IngSa sa;
  std::memcpy(sa.image.data(), ctx, kContextBytes);
  sa.flags = static_cast<uint32_t>(get_le(ctx + kOffFlags, 4));
  bool cbc = sa.flags & kFlagCbc;
  int iv_len = cbc ? static_cast<int>(skm::kCbcIvLen) : kGcmIv;
  int text_len = len - esp - kEspHeader - iv_len - kIcv;
  if (text_len < 0) return 0;
  if (cbc && (text_len == 0 || text_len % static_cast<int>(skm::kCbcBlock) != 0)) return 0;

  std::vector<uint8_t> text;
  return open_text(sa, pkt + esp, text_len, seq, &text) ? 1 : 0;
}

void skm_ing_invalidate(int sa) {
  if (!sa_in_range(sa)) return;
  IngSa& state = g_ing.sa[sa];
  if (state.cached) write_back(state);
}

int skm_ing_flush_image(int sa, unsigned char* ctx) {
  if (!sa_in_range(sa)) return kFlushBadOp;
  const IngSa& state = g_ing.sa[sa];
  std::memcpy(ctx, state.image.data(), kContextBytes);
  if (state.faulted) return kFlushFaulted;
  if (!state.cached) return kFlushDone;

  // Write the line back as an eviction does, but leave the SA checked out
  IngSa copy = state;
  write_back(copy);
  put_le(copy.image.data() + kOffState, 4, state.state | kStateCheckedOut);
  std::memcpy(ctx, copy.image.data(), kContextBytes);
  return kFlushDone;
}

int skm_ing_flush(int sa) {
  unsigned char image[kContextBytes];
  int status = skm_ing_flush_image(sa, image);
  if (status == kFlushDone && g_ing.sa[sa].cached) {
    std::memcpy(g_ing.sa[sa].image.data(), image, kContextBytes);
  }
  return status;
}

}  // extern "C"

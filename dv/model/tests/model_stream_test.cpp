// =============================================================================
// model_stream_test.cpp : stream framing, TUSER and CRC checks
// =============================================================================
#include <cstdio>
#include <exception>
#include <random>
#include <string>
#include <vector>

#include "model_check.h"
#include "vgm_stream.h"

using namespace vgm;

int main() {
  CheckLog        log("model_stream");
  std::mt19937_64 random(0x57ea);

  try {
    // CRC-32 check value of "123456789"
    const uint8_t text[] = {'1', '2', '3', '4', '5', '6', '7', '8', '9'};
    uint32_t      crc = crc32_end(crc32_update(crc32_begin(), text, sizeof(text)));
    log.check(crc == 0xcbf43926u, "CRC-32 check value", std::to_string(crc));

    // TUSER fields
    ChunkUser user = chunk_user(5, 2, true, true, 19);
    log.check(user.pack() == (8u | 16u | 32u | (3u << 6) | (5u << 10)), "TUSER bit positions");
    log.check(chunk_user(0, 0, false, false, 0).pack() == 3u && chunk_user(0, 1, false, false, 0).pack() == 4u,
              "start of frame and start of line");
    log.check(ChunkUser::unpack(user.pack()) == user && chunk_user(2159, 3, false, false, 0).line == 2159,
              "TUSER round trip");

    // Beats of a 675-byte chunk
    std::vector<uint8_t> chunk(675);
    for (auto& byte : chunk) byte = uint8_t(random());
    std::vector<Beat> beats = chunk_beats(chunk, user);
    bool              shape = beats.size() == 85 && beats.back().keep == 0x07 && beats.back().last &&
                 !beats[83].last && beats[83].keep == 0xff && beats[1].user == 0 &&
                 beats[0].user == user.pack() && uint8_t(beats[2].data >> 40) == chunk[21];
    std::vector<uint8_t> back;
    ChunkUser            back_user;
    bool                 framed = beats_to_chunk(beats, back, back_user);
    log.check(shape && framed && back == chunk && back_user == user, "beats of a 675-byte chunk");
    beats[10].keep = 0x7f;
    log.check(!beats_to_chunk(beats, back, back_user), "broken TKEEP is detected");

    // Eye encoder and decoder
    EyeEncoder            encoder(256, false);
    EyeDecoder            decoder(256, false);
    std::vector<uint32_t> line(256);
    bool                  same = true;
    for (int y = 0; y < 40; ++y) {
      for (auto& pixel : line) pixel = uint32_t(random()) & 0x3fffffffu;
      auto chunks = encoder.encode_line(line.data(), y, y % 7 == 3);
      for (int s = 0; s < 4; ++s) {
        decoder.decode(s, chunks[s].data(), chunks[s].size(), y);
        same &= chunks[s].size() == 64 && decoder.slice(s).recon() == encoder.slice(s).recon();
      }
    }
    log.check(same, "eye encoder and decoder stay in step over 40 lines");
  } catch (const std::exception& error) {
    log.check(false, "exception", error.what());
  }

  return log.finish();
}

// APB4 host driver

#pragma once

#include <cstdint>
#include <functional>

#include "log.h"
#include "pins.h"
#include "rng.h"

namespace tb {

class ApbHost {
 public:
  ApbHost(Rng& rng, Log& log) : rng_(rng), log_(log) {}

  // PPROT, and PSTRB on reads, are ignored by the block, so they are random by
  // default. A write carries the strobes it is given, all four by default.
  bool random_side_fields = true;

  // Wait states that an access may see; any other wait state is an error
  std::function<int(bool write, uint16_t addr)> wait_bound = [](bool, uint16_t) { return 0; };

  // Longest run of wait states seen since the last clear
  int max_waited = 0;

  // Draw the same random numbers in every cycle, busy or not, so that a run
  // repeats exactly when a test moves or adds an APB access
  bool steady_draws = false;

  void start(bool write, uint16_t addr, uint32_t data, uint8_t strb = 0xF) {
    write_ = write;
    addr_ = addr;
    data_ = data;
    if (steady_draws) {
      strb_ = write ? strb : static_cast<uint8_t>((addr ^ data ^ (data >> 9)) & 0xF);
      prot_ = static_cast<uint8_t>((data >> 4) & 0x7);
    } else {
      const bool draw = random_side_fields;
      const uint8_t random_strb = draw ? static_cast<uint8_t>(rng_.below(16)) : 0xF;
      strb_ = write ? strb : random_strb;
      prot_ = draw ? static_cast<uint8_t>(rng_.below(8)) : 0;
    }
    state_ = State::kSetup;
    waited_ = 0;
    bound_ = wait_bound(write, addr);
  }

  bool busy() const { return state_ == State::kSetup || state_ == State::kAccess; }
  bool in_access() const { return state_ == State::kAccess; }
  uint32_t rdata() const { return rdata_; }
  bool slverr() const { return slverr_; }
  int waited() const { return waited_; }
  void abandon() { state_ = State::kIdle; }

  // Hold an access phase open with no transfer in progress, to probe PREADY in reset
  void hold_access(uint16_t addr) {
    start(false, addr, 0);
    state_ = State::kAccess;
    holding_ = true;
  }

  void release() {
    holding_ = false;
    state_ = State::kIdle;
  }

  void drive(Pins& pins) {
    if (steady_draws) {
      drive_steady(pins);
      return;
    }
    if (state_ == State::kIdle || state_ == State::kDone) {
      pins.psel = 0;
      pins.penable = 0;
      pins.pwrite = static_cast<uint8_t>(rng_.below(2));
      pins.paddr = static_cast<uint16_t>(rng_.below(4096));
      pins.pwdata = rng_.u32();
      return;
    }
    pins.psel = 1;
    pins.penable = state_ == State::kAccess ? 1 : 0;
    pins.pwrite = write_ ? 1 : 0;
    pins.paddr = addr_;
    pins.pwdata = write_ ? data_ : rng_.u32();
    pins.pstrb = strb_;
    pins.pprot = prot_;
  }

  void sample(const Pins& pins, bool in_reset) {
    if (in_reset && pins.pready) {
      log_.error("PREADY high while the block is in reset");
    }
    if (state_ == State::kSetup) {
      state_ = State::kAccess;
      return;
    }
    if (state_ != State::kAccess || holding_) {
      return;
    }
    if (pins.pready) {
      rdata_ = pins.prdata;
      slverr_ = pins.pslverr != 0;
      state_ = State::kDone;
      return;
    }
    if (in_reset) {
      return;
    }
    ++waited_;
    max_waited = waited_ > max_waited ? waited_ : max_waited;
    if (waited_ == bound_ + 1) {
      log_.error(fmt("APB %s 0x%03x got more than %d wait states", write_ ? "write" : "read",
                     addr_, bound_));
    }
  }

 private:
  enum class State { kIdle, kSetup, kAccess, kDone };

  void drive_steady(Pins& pins) {
    const uint8_t write = static_cast<uint8_t>(rng_.below(2));
    const uint16_t addr = static_cast<uint16_t>(rng_.below(4096));
    const uint32_t data = rng_.u32();
    const bool idle = state_ == State::kIdle || state_ == State::kDone;
    pins.psel = idle ? 0 : 1;
    pins.penable = state_ == State::kAccess ? 1 : 0;
    pins.pwrite = idle ? write : (write_ ? 1 : 0);
    pins.paddr = idle ? addr : addr_;
    pins.pwdata = idle || !write_ ? data : data_;
    if (!idle) {
      pins.pstrb = strb_;
      pins.pprot = prot_;
    }
  }

  Rng& rng_;
  Log& log_;
  State state_ = State::kIdle;
  bool holding_ = false;
  bool write_ = false;
  uint16_t addr_ = 0;
  uint32_t data_ = 0;
  uint8_t strb_ = 0xF;
  uint8_t prot_ = 0;
  uint32_t rdata_ = 0;
  bool slverr_ = false;
  int waited_ = 0;
  int bound_ = 0;
};

}  // namespace tb

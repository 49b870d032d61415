// AXI transaction on a subordinate port

#pragma once

#include <cstdint>
#include <memory>
#include <string>
#include <vector>

#include "pins.h"

struct AxiTxn {
  // Request
  int port = 0;
  bool write = false;
  uint8_t id = 0;
  uint64_t addr = 0;
  int len = 0;
  int size = 4;
  int burst = 1;
  uint8_t user = 0;
  std::vector<SubBeat> wdata;
  std::vector<uint16_t> wstrb;

  // Progress, in cycles
  uint64_t serial = 0;
  uint64_t t_issue = 0;
  uint64_t t_accept = 0;
  uint64_t t_wlast = 0;
  uint64_t t_first = 0;
  uint64_t t_done = 0;
  bool issued = false;
  bool accepted = false;
  bool wlast_sent = false;
  bool done = false;

  // Response
  std::vector<SubBeat> rdata;
  std::vector<uint8_t> rresp;
  uint8_t bresp = 0;

  // Response every beat must carry, or -1 for the model's prediction
  int expect_resp = -1;
  // Response of each R beat, when given; overrides expect_resp
  std::vector<int> expect_beats;

  int beats() const { return len + 1; }
};

using TxnPtr = std::shared_ptr<AxiTxn>;

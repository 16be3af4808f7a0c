#pragma once

#include <cstdint>
#include <vector>

#include "hx_model.h"

// Reference of doc/tree.rst, written from the document alone: every child of a
// level is listed and sorted, with no enumerator or comparison matrix.
namespace lvlref {

struct Geometry {
  int levels = 0;  // L = 2 n
  int member = 0;
  int level = 0;  // real level j, counted from the bottom
  int base = 0;   // member's first engine position
  bool first = false;
};

struct Stats {
  uint64_t nodes = 0;
  uint64_t decisions = 0;
  uint64_t k_sum = 0;
  // what a run exercised, for the testbench's coverage check
  uint64_t sic_levels = 0;
  uint64_t gamma_levels = 0;
  uint64_t capped_levels = 0;  // K_out cut to K_in * P
  uint64_t tied_survivors = 0;  // a survivor with the PED of the one before it
  uint64_t passenger_only = 0;  // records past K_out
  uint64_t through_levels = 0;
  uint64_t zero_diag_levels = 0;  // rr = 0
  uint64_t weighted_levels = 0;  // a prior bundle's level with a non-zero penalty
  uint64_t falling_survivors = 0;  // a survivor below the PED of the one before it
};

Geometry geometry(int position, int streams);

// Real R of one member from the scaled complex R: r[a][b] = R(a, b).
hx::RColumns real_columns(int streams, const hx::RMat& r);

int bundle_members(int streams);

std::vector<hx::Record> engine(int position, const hx::SlotDesc& desc,
                               const hx::RColumns& columns, const hx::Bundle& bundle,
                               const std::vector<hx::Record>& in, Stats* stats);

// The same for a bundle with the prior option, taking entry `position` of its
// converted priors. Without the option in the sideband the priors are not read.
std::vector<hx::Record> engine(int position, const hx::SlotDesc& desc,
                               const hx::RColumns& columns, const hx::Bundle& bundle,
                               const hx::Prior& prior, const std::vector<hx::Record>& in,
                               Stats* stats);

// All sixteen engines; leaf records carry res = 0.
std::vector<hx::Record> tree(const hx::SlotDesc& desc, const hx::RColumns& columns,
                             const hx::Record& root, const hx::Bundle& bundle, Stats* stats);
std::vector<hx::Record> tree(const hx::SlotDesc& desc, const hx::RColumns& columns,
                             const hx::Record& root, const hx::Bundle& bundle,
                             const hx::Prior& prior, Stats* stats);

}  // namespace lvlref

// Line-driven front of the nulling model for dv/model/null_scipy.py
//   adj L d0 d1 d2 r01re r01im r02re r02im r12re r12im
//   cfg MODE B A L MIN
//   s M re0 im0 re1 im1 re2 im2

#include <cstdio>
#include <iostream>
#include <sstream>
#include <string>

#include "bg_null.h"

namespace {

void print_adj(const BgNullAdj& a) {
  printf(" %lld %lld %lld %u %d %d %d %lld", (long long)a.dl[0], (long long)a.dl[1], (long long)a.dl[2], a.sr,
         a.sm, a.sat ? 1 : 0, a.x_low ? 1 : 0, (long long)a.x);
  for (int c = 0; c < 3; c++) printf(" %u", a.diag[c]);
  for (int c = 0; c < 3; c++) printf(" %d %d", a.off[c].re, a.off[c].im);
}

}  // namespace

int main() {
  BgNull unit;
  std::string line;
  while (std::getline(std::cin, line)) {
    std::istringstream in(line);
    std::string op;
    if (!(in >> op)) continue;
    if (op == "adj") {
      unsigned l;
      BgNullR rs;
      in >> l;
      for (auto& v : rs) in >> v;
      printf("adj");
      print_adj(BgNull::adjugate(rs, l));
      printf("\n");
    } else if (op == "cfg") {
      BgNullCfg c;
      in >> c.mode >> c.b >> c.shift >> c.l >> c.min;
      unit.reset(c);
    } else if (op == "s") {
      uint64_t m;
      int v[6];
      in >> m;
      for (int& x : v) in >> x;
      BgCplx16 x[3];
      for (int c = 0; c < 3; c++) {
        x[c].re = int16_t(v[2 * c]);
        x[c].im = int16_t(v[2 * c + 1]);
      }
      BgNullEnd e;
      if (unit.sample(m, x, &e)) {
        printf("end %u %u %d %d %d", e.m_last, e.n, e.skipped ? 1 : 0, e.published ? 1 : 0, e.mat.ident ? 1 : 0);
        for (int i = 0; i < 9; i++) printf(" %lld", (long long)unit.rs()[i]);
        print_adj(e.adj);
        printf("\n");
      }
    } else {
      fprintf(stderr, "unknown command %s\n", op.c_str());
      return 2;
    }
    if (in.fail()) {
      fprintf(stderr, "unparsed line: %s\n", line.c_str());
      return 2;
    }
  }
  return 0;
}

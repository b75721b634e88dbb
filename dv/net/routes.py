#!/usr/bin/env python3
"""Unicast tables and dependency masks for the network reconfiguration tests."""

import argparse
import pathlib
import sys

import numpy as np

EAST, WEST, SOUTH, NORTH, HOST = range(5)
NUM_PORTS = 5
NUM_VLS = 4
ACTIVE_VLS = 2
NONE = 0xFFFFFFFF

SCENARIOS = {
    "torus4_ud": ("torus", 4, ("ud", 0), ("ud", 10)),
    "mesh4_ud": ("mesh", 4, ("ud", 0), ("ud", 15)),
    "mesh8_ud": ("mesh", 8, ("ud", 0), ("ud", 63)),
    "mesh4_xy_ud": ("mesh", 4, ("xy", None), ("ud", 0)),
    "mesh4_xy_yx": ("mesh", 4, ("xy", None), ("yx", None)),
}


class Network:
    def __init__(self, kind, size):
        self.kind = kind
        self.size = size
        self.count = size * size
        self.neighbour = np.full((self.count, 4), -1, dtype=np.int64)
        for s in range(self.count):
            x, y = s % size, s // size
            for port, (dx, dy) in enumerate(((1, 0), (-1, 0), (0, 1), (0, -1))):
                nx, ny = x + dx, y + dy
                if kind == "torus":
                    nx, ny = nx % size, ny % size
                elif not (0 <= nx < size and 0 <= ny < size):
                    continue
                self.neighbour[s, port] = ny * size + nx
        # The far end of port p is port p ^ 1 (east meets west, south meets north)
        self.far_port = np.array([WEST, EAST, NORTH, SOUTH])

    def links(self):
        return [(s, p) for s in range(self.count) for p in range(4) if self.neighbour[s, p] >= 0]


def bfs_levels(net, root):
    level = np.full(net.count, -1, dtype=np.int64)
    level[root] = 0
    frontier = [root]
    while frontier:
        following = []
        for s in frontier:
            for t in net.neighbour[s]:
                if t >= 0 and level[t] < 0:
                    level[t] = level[s] + 1
                    following.append(int(t))
        frontier = following
    if (level < 0).any():
        raise SystemExit("network is not connected")
    return level


def updown_table(net, root):
    # A link goes up toward the lower (BFS level, switch index), so every link
    # has exactly one up end and the up links form a DAG that ends at the root.
    level = bfs_levels(net, root)
    rank = level * net.count + np.arange(net.count)
    inf = 1 << 30
    table = np.zeros((net.count, net.count), dtype=np.int64)
    for d in range(net.count):
        # Down-only distance to d, by relaxation over down links
        down = np.full(net.count, inf, dtype=np.int64)
        down[d] = 0
        changed = True
        while changed:
            changed = False
            for s in range(net.count):
                for p in range(4):
                    t = net.neighbour[s, p]
                    if t >= 0 and rank[t] > rank[s] and down[t] + 1 < down[s]:
                        down[s] = down[t] + 1
                        changed = True

        # A switch with a down-only path always takes it, so a packet that has
        # gone down never meets a table entry that sends it up again.
        total = np.full(net.count, inf, dtype=np.int64)
        for s in np.argsort(rank, kind="stable"):
            if s == d:
                table[s, d] = HOST
                total[s] = 0
                continue
            if down[s] < inf:
                total[s] = down[s]
                table[s, d] = min(p for p in range(4) if net.neighbour[s, p] >= 0
                                  and rank[net.neighbour[s, p]] > rank[s]
                                  and down[net.neighbour[s, p]] == down[s] - 1)
                continue
            best = None
            for p in range(4):
                t = net.neighbour[s, p]
                if t >= 0 and rank[t] < rank[s] and (best is None or total[t] < best[0]):
                    best = (total[t], p)
            total[s] = best[0] + 1
            table[s, d] = best[1]
    return table


def dimension_table(net, order):
    if net.kind != "mesh":
        raise SystemExit("dimension-order routing is generated for meshes only")
    table = np.zeros((net.count, net.count), dtype=np.int64)
    for s in range(net.count):
        for d in range(net.count):
            sx, sy, dx, dy = s % net.size, s // net.size, d % net.size, d // net.size
            moves = []
            for axis in order:
                if axis == "x" and sx != dx:
                    moves.append(EAST if dx > sx else WEST)
                if axis == "y" and sy != dy:
                    moves.append(SOUTH if dy > sy else NORTH)
            table[s, d] = moves[0] if moves else HOST
    return table


def make_table(net, function):
    name, root = function
    if name == "ud":
        return updown_table(net, root)
    return dimension_table(net, name)


def paths(net, table):
    # Every hop as (switch, input port, output port), host input at the source
    hops = []
    for src in range(net.count):
        for dst in range(net.count):
            if src == dst:
                continue
            s, inport, seen = src, HOST, set()
            while True:
                if s in seen:
                    raise SystemExit(f"routing loop from {src} to {dst}")
                seen.add(s)
                out = int(table[s, dst])
                if out != HOST and net.neighbour[s, out] < 0:
                    raise SystemExit(f"switch {s} routes {dst} to unconnected port {out}")
                hops.append((s, inport, out))
                if out == HOST:
                    if s != dst:
                        raise SystemExit(f"switch {s} ejects a packet for {dst}")
                    break
                s, inport = int(net.neighbour[s, out]), int(net.far_port[out])
    return np.array(hops, dtype=np.int64)


def check_acyclic(net, hops, label):
    # Channel dependency graph on VL 0. Channel (s, p) is the link leaving switch s on port p,
    # and a hop that enters s on port i uses the channel that left its neighbour on the far port.
    links = net.links()
    index = {link: k for k, link in enumerate(links)}
    graph = np.zeros((len(links), len(links)), dtype=bool)
    for s, inport, out in hops:
        if inport == HOST or out == HOST:
            continue
        upstream = int(net.neighbour[s, inport])
        graph[index[(upstream, int(net.far_port[inport]))], index[(int(s), int(out))]] = True

    # Peel channels without predecessors, and whatever is left holds a cycle
    alive = np.ones(len(links), dtype=bool)
    while True:
        indegree = graph[alive][:, alive].sum(axis=0)
        sources = np.flatnonzero(alive)[indegree == 0]
        if sources.size == 0:
            break
        alive[sources] = False
    if alive.any():
        stuck = [links[k] for k in np.flatnonzero(alive)]
        raise SystemExit(f"{label}: channel dependency graph has a cycle through {stuck[:8]}")
    return int(graph.sum())


def dependency_masks(net, hops):
    port_masks = np.zeros((net.count, NUM_PORTS), dtype=np.int64)
    for s, inport, out in hops:
        port_masks[s, out] |= 1 << inport
    masks = np.zeros((net.count, NUM_PORTS * NUM_VLS), dtype=np.int64)
    for vl in range(ACTIVE_VLS):
        for out in range(NUM_PORTS):
            for inport in range(NUM_PORTS):
                hit = (port_masks[:, out] >> inport) & 1
                masks[:, out * NUM_VLS + vl] |= hit << (inport * NUM_VLS + vl)
    return masks


def render(name):
    kind, size, old_fn, new_fn = SCENARIOS[name]
    net = Network(kind, size)
    tables, masks, edges = [], None, []
    for label, function in (("old", old_fn), ("new", new_fn)):
        table = make_table(net, function)
        hops = paths(net, table)
        edges.append(check_acyclic(net, hops, f"{name} {label}"))
        tables.append(table)
        if label == "old":
            masks = dependency_masks(net, hops)

    def describe(function):
        fn, root = function
        return f"up*/down* root {root}" if fn == "ud" else fn.upper()

    lines = [
        f"// Generated by dv/net/routes.py for {name}; edit the generator, not this file",
        f"// {size}x{size} {kind}, {describe(old_fn)} to {describe(new_fn)}, "
        f"CDG edges on VL 0: {edges[0]} old, {edges[1]} new, both acyclic",
        "// switches, active VLs, channels per switch",
        f"{net.count:08x}",
        f"{ACTIVE_VLS:08x}",
        f"{NUM_PORTS * NUM_VLS:08x}",
    ]
    for s in range(net.count):
        lines.append(f"// switch {s}: neighbour per port, old ports, new ports, masks")
        for p in range(4):
            t = net.neighbour[s, p]
            lines.append(f"{NONE:08x}" if t < 0 else f"{(int(t) << 8) | int(net.far_port[p]):08x}")
        lines += [f"{int(v):08x}" for v in tables[0][s]]
        lines += [f"{int(v):08x}" for v in tables[1][s]]
        lines += [f"{int(v):08x}" for v in masks[s]]
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=str(pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases"))
    parser.add_argument("--check", action="store_true",
                        help="compare with the files in --out instead of writing them")
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    stale = []
    for name in SCENARIOS:
        text = render(name)
        path = out / f"net_{name}.hex"
        if args.check:
            if not path.exists() or path.read_text() != text:
                stale.append(path.name)
        else:
            path.write_text(text)
        print(f"{name}: {text.splitlines()[1][3:]}")
    if stale:
        print("out of date: " + ", ".join(stale), file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())

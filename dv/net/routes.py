#!/usr/bin/env python3
"""Routing tables, adaptive groups, multicast trees and dependency masks for the network tests."""

import argparse
import pathlib
import sys

import numpy as np

EAST, WEST, SOUTH, NORTH, HOST = range(5)
NUM_PORTS = 5
NUM_VLS = 4
ACTIVE_VLS = 4
ADAPTIVE_VLS = (2, 3)
NUM_GROUPS = 6
NONE = 0xFFFFFFFF

# name: topology, size, Rold, Rnew, failed link (switch, port) or None
SCENARIOS = {
    "torus4_ud": ("torus", 4, ("ud", 0), ("ud", 10), None),
    "mesh4_ud": ("mesh", 4, ("ud", 0), ("ud", 15), None),
    "mesh8_ud": ("mesh", 8, ("ud", 0), ("ud", 63), None),
    "mesh4_xy_ud": ("mesh", 4, ("xy", None), ("ud", 0), None),
    "mesh4_xy_yx": ("mesh", 4, ("xy", None), ("yx", None), None),
    "mesh4_ud_fail": ("mesh", 4, ("ud", 0), ("ud", 15), (5, EAST)),
}


class Network:
    def __init__(self, kind, size, failed=None):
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
        if failed is not None:
            s, p = failed
            t = int(self.neighbour[s, p])
            self.neighbour[s, p] = -1
            self.neighbour[t, self.far_port[p]] = -1

    def links(self):
        return [(s, p) for s in range(self.count) for p in range(4) if self.neighbour[s, p] >= 0]

    def step(self, s, p):
        return int(self.neighbour[s, p]), int(self.far_port[p])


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


class Function:
    """One routing function: primary port, adaptive group and multicast tree ports per switch."""

    def __init__(self, net, name, root):
        self.net = net
        self.name = name
        self.root = root
        n = net.count
        self.primary = np.zeros((n, n), dtype=np.int64)
        self.group = [[[] for _ in range(n)] for _ in range(n)]
        if name == "ud":
            self.updown()
        else:
            self.dimension_order()
        self.tree = self.spanning_tree()

    # Up*/down*: a link goes up toward the lower (BFS level, switch index), so every link has
    # exactly one up end and the up links form a DAG that ends at the root.
    def updown(self):
        net = self.net
        level = bfs_levels(net, self.root)
        self.rank = level * net.count + np.arange(net.count)
        rank = self.rank
        inf = 1 << 30
        for d in range(net.count):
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

            # A switch with a down-only path always takes one, so a packet that has gone down
            # never meets an entry that sends it up again. The group holds every port that
            # shortens the legal path by one hop.
            total = np.full(net.count, inf, dtype=np.int64)
            for s in np.argsort(rank, kind="stable"):
                s = int(s)
                if s == d:
                    self.primary[s, d] = HOST
                    self.group[s][d] = [HOST]
                    total[s] = 0
                    continue
                ports = [p for p in range(4) if net.neighbour[s, p] >= 0]
                if down[s] < inf:
                    total[s] = down[s]
                    group = [p for p in ports if rank[net.neighbour[s, p]] > rank[s]
                             and down[net.neighbour[s, p]] == down[s] - 1]
                else:
                    up = [p for p in ports if rank[net.neighbour[s, p]] < rank[s]]
                    total[s] = min(total[net.neighbour[s, p]] for p in up) + 1
                    group = [p for p in up if total[net.neighbour[s, p]] == total[s] - 1]
                self.primary[s, d] = group[0]
                self.group[s][d] = group

    # XY or YX, with the minimal turns of west-first (XY) or north-first (YX) as the group
    def dimension_order(self):
        net = self.net
        if net.kind != "mesh":
            raise SystemExit("dimension-order routing is generated for meshes only")
        for s in range(net.count):
            for d in range(net.count):
                sx, sy, dx, dy = s % net.size, s // net.size, d % net.size, d // net.size
                xmove = [EAST] if dx > sx else [WEST] if dx < sx else []
                ymove = [SOUTH] if dy > sy else [NORTH] if dy < sy else []
                order = xmove + ymove if self.name == "xy" else ymove + xmove
                if not order:
                    self.primary[s, d] = HOST
                    self.group[s][d] = [HOST]
                    continue
                first = WEST if self.name == "xy" else NORTH
                self.primary[s, d] = order[0]
                self.group[s][d] = [first] if first in order else order

    # Multicast spanning tree, as ports per switch. Up*/down* takes the BFS tree of its root;
    # XY uses column 0 and every row, YX row 0 and every column, so that the tree's turns are
    # among those the function's group allows.
    def spanning_tree(self):
        net = self.net
        tree = [set() for _ in range(net.count)]

        def join(s, p):
            t, q = net.step(s, p)
            tree[s].add(p)
            tree[t].add(q)

        if self.name == "ud":
            level = bfs_levels(net, self.root)
            for s in range(net.count):
                if s == self.root:
                    continue
                parents = [p for p in range(4) if net.neighbour[s, p] >= 0
                           and level[net.neighbour[s, p]] == level[s] - 1]
                join(s, min(parents, key=lambda p: self.rank[net.neighbour[s, p]]))
        else:
            along = (EAST,) if self.name == "xy" else (SOUTH,)
            spine = (SOUTH,) if self.name == "xy" else (EAST,)
            for s in range(net.count):
                x, y = s % net.size, s // net.size
                for p in along:
                    if net.neighbour[s, p] >= 0:
                        join(s, p)
                on_spine = x == 0 if self.name == "xy" else y == 0
                for p in spine:
                    if on_spine and net.neighbour[s, p] >= 0:
                        join(s, p)
        return tree

    # Tree of one group, pruned to its members, with the host port on every member
    def group_masks(self, members):
        net = self.net
        tree = [set(ports) for ports in self.tree]
        pruned = True
        while pruned:
            pruned = False
            for s in range(net.count):
                if s not in members and len(tree[s]) == 1:
                    p = tree[s].pop()
                    t, q = net.step(s, p)
                    tree[t].discard(q)
                    pruned = True
        masks = np.zeros(net.count, dtype=np.int64)
        for s in range(net.count):
            for p in tree[s]:
                masks[s] |= 1 << p
            if s in members:
                masks[s] |= 1 << HOST
        return masks


def unicast_hops(net, fn, adaptive):
    # Every hop as (switch, input port, output port), from every source host, for every choice
    hops = set()
    for dst in range(net.count):
        seen = set()
        frontier = [(src, HOST) for src in range(net.count) if src != dst]
        for _ in range(4 * net.count):
            following = []
            for s, inport in frontier:
                if (s, inport) in seen:
                    continue
                seen.add((s, inport))
                outs = fn.group[s][dst] if adaptive else [int(fn.primary[s, dst])]
                for out in outs:
                    if out != HOST and net.neighbour[s, out] < 0:
                        raise SystemExit(f"switch {s} routes {dst} to unconnected port {out}")
                    if (out == HOST) != (s == dst):
                        raise SystemExit(f"switch {s} sends a packet for {dst} to port {out}")
                    hops.add((s, inport, out))
                    if out != HOST:
                        following.append(net.step(s, out))
            frontier = following
        if frontier:
            raise SystemExit(f"{fn.name}: packets for {dst} do not all arrive")
    return hops


def multicast_hops(net, masks_by_group, groups):
    hops = set()
    for masks, members in zip(masks_by_group, groups):
        for src in members:
            frontier, visited = [(src, HOST)], set()
            while frontier:
                s, inport = frontier.pop()
                if (s, inport) in visited:
                    raise SystemExit(f"multicast tree has a loop at switch {s}")
                visited.add((s, inport))
                for out in range(NUM_PORTS):
                    if out == inport or not (masks[s] >> out) & 1:
                        continue
                    hops.add((s, inport, out))
                    if out != HOST:
                        frontier.append(net.step(s, out))
            reached = {s for s, _ in visited}
            if not set(members) <= reached:
                raise SystemExit(f"multicast tree from {src} misses {set(members) - reached}")
    return hops


def check_acyclic(net, hops, label):
    # Channel dependency graph of one VL. Channel (s, p) is the link leaving switch s on port p,
    # and a hop that enters s on port i depends on the channel that left its neighbour.
    links = net.links()
    index = {link: k for k, link in enumerate(links)}
    graph = np.zeros((len(links), len(links)), dtype=bool)
    for s, inport, out in hops:
        if inport == HOST or out == HOST:
            continue
        upstream, far = net.step(s, inport)
        graph[index[(upstream, far)], index[(s, out)]] = True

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


def dependency_masks(net, hops_by_vl):
    masks = np.zeros((net.count, NUM_PORTS * NUM_VLS), dtype=np.int64)
    for vl, hops in enumerate(hops_by_vl):
        for s, inport, out in hops:
            masks[s, out * NUM_VLS + vl] |= 1 << (inport * NUM_VLS + vl)
    return masks


def uc_image(fn, s, d):
    group = list(fn.group[s][d])
    word = 1 | (int(fn.primary[s, d]) << 4) | ((len(group) - 1) << 8)
    group += [group[-1]] * (4 - len(group))
    for k, p in enumerate(group):
        word |= p << (12 + 4 * k)
    return word


def pick_groups(name, count):
    # Fixed draw per scenario, so that the case files do not change between runs
    rng = np.random.default_rng(sum(map(ord, name)))
    groups = []
    for _ in range(NUM_GROUPS):
        size = int(rng.integers(3, 7 if count <= 16 else 11))
        groups.append(sorted(int(s) for s in rng.choice(count, size=size, replace=False)))
    return groups


def render(name):
    kind, size, old_fn, new_fn, failed = SCENARIOS[name]
    full = Network(kind, size)
    groups = pick_groups(name, full.count)
    summary, functions, mc_masks, masks = [], [], [], None
    for label, spec, net in (("old", old_fn, full), ("new", new_fn, Network(kind, size, failed))):
        fn = Function(net, *spec)
        group_masks = [fn.group_masks(members) for members in groups]
        mc = multicast_hops(net, group_masks, groups)
        fixed = unicast_hops(net, fn, False) | mc
        adaptive = unicast_hops(net, fn, True) | mc
        edges = (check_acyclic(net, fixed, f"{name} {label} deterministic"),
                 check_acyclic(net, adaptive, f"{name} {label} adaptive"))
        summary.append(f"{label} {edges[0]}/{edges[1]}")
        functions.append(fn)
        mc_masks.append(group_masks)
        if label == "old":
            masks = dependency_masks(net, [adaptive if vl in ADAPTIVE_VLS else fixed
                                           for vl in range(ACTIVE_VLS)])
            if failed is not None:
                s, p = failed
                t, q = net.step(s, p)
                ends = {(s, p), net.step(s, p)}
                uses = sum(1 for hop in adaptive if (hop[0], hop[2]) in ends)
                if uses == 0:
                    raise SystemExit(f"{name}: Rold does not use the failed link")
                summary.append(f"{uses} Rold hops on the failed link")

    def describe(spec):
        fn, root = spec
        return f"up*/down* root {root}" if fn == "ud" else fn.upper()

    adaptive_mask = sum(1 << vl for vl in ADAPTIVE_VLS)
    lines = [
        f"// Generated by dv/net/routes.py for {name}; edit the generator, not this file",
        f"// {size}x{size} {kind}, {describe(old_fn)} to {describe(new_fn)}"
        + (f", link {failed[0]}.{failed[1]} fails" if failed else ""),
        f"// CDG edges per VL, deterministic/adaptive, all acyclic: {', '.join(summary)}",
        "// groups: " + "; ".join(" ".join(map(str, g)) for g in groups),
        "// switches, active VLs, channels per switch, adaptive VLs, groups, failed link",
        f"{full.count:08x}",
        f"{ACTIVE_VLS:08x}",
        f"{NUM_PORTS * NUM_VLS:08x}",
        f"{adaptive_mask:08x}",
        f"{NUM_GROUPS:08x}",
        f"{NONE:08x}" if failed is None else f"{(failed[0] << 8) | failed[1]:08x}",
    ]
    for s in range(full.count):
        lines.append(f"// switch {s}: neighbour per port, old and new unicast entries, "
                     "old and new multicast masks, dependency masks")
        for p in range(4):
            t = full.neighbour[s, p]
            lines.append(f"{NONE:08x}" if t < 0 else f"{(int(t) << 8) | int(full.far_port[p]):08x}")
        for fn in functions:
            lines += [f"{uc_image(fn, s, d):08x}" for d in range(full.count)]
        for group_masks in mc_masks:
            lines += [f"{int(m[s]):08x}" for m in group_masks]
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
        print(f"{name}: {text.splitlines()[2][3:]}")
    if stale:
        print("out of date: " + ", ".join(stale), file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())

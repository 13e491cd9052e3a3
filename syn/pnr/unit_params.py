#!/usr/bin/env python3
# ============================================================================
# unit_params.py : parameters of unit instances against the laid-out units
# ============================================================================

import json
import sys


class AstError(Exception):
    pass


def parameters(body):
    values = {}
    for member in body.get("members", []):
        if member.get("kind") == "Parameter" and member.get("isPort") \
                and not member.get("isLocal"):
            values[member["name"]] = member.get("value")
    return values


def index_bodies(node, bodies):
    if isinstance(node, list):
        for item in node:
            index_bodies(item, bodies)
    elif isinstance(node, dict):
        if node.get("kind") == "InstanceBody":
            bodies[node.get("addr")] = node
        for value in node.values():
            if isinstance(value, (dict, list)):
                index_bodies(value, bodies)


def top_body(ast, name, bodies):
    for member in ast["design"]["members"]:
        if member.get("kind") == "Instance" and member["name"] == name:
            body = member["body"]
            return body if isinstance(body, dict) else bodies.get(int(str(body).split()[0]))
    return None


def collect(node, path, units, bodies, found):
    if isinstance(node, list):
        for item in node:
            collect(item, path, units, bodies, found)
        return
    if not isinstance(node, dict):
        return
    kind = node.get("kind")
    if kind == "Instance":
        # A body met before is written as its address and name
        body = node.get("body")
        if not isinstance(body, dict):
            body = bodies.get(int(str(body).split()[0]))
        if body is None:
            raise AstError(f"no body for instance {path}{node['name']}")
        name = path + node["name"]
        # The definition is written as its address and name
        module = str(body.get("definition", "")).split()[-1:]
        if module and module[0] in units:
            found.append((name, module[0], parameters(body)))
            return
        collect(body.get("members", []), name + ".", units, bodies, found)
        return
    if kind == "GenerateBlockArray":
        for block in node.get("members", []):
            if block.get("kind") == "GenerateBlock":
                index = block.get("constructIndex")
                collect(block.get("members", []), f"{path}{node['name']}[{index}].",
                        units, bodies, found)
        return
    if kind == "GenerateBlock":
        if node.get("isUninstantiated"):
            return
        prefix = f"{path}{node['name']}." if node.get("name") else path
        collect(node.get("members", []), prefix, units, bodies, found)
        return
    for key, value in node.items():
        if isinstance(value, (dict, list)):
            collect(value, path, units, bodies, found)


def main():
    if len(sys.argv) < 5:
        sys.exit("usage: unit_params.py TOP_AST_JSON UNITS_AST_JSON TOP UNIT_MODULE...")
    top_ast = json.load(open(sys.argv[1]))
    unit_ast = json.load(open(sys.argv[2]))
    top = sys.argv[3]
    units = set(sys.argv[4:])

    # The units are elaborated alone, at their defaults, as they were laid out
    defaults = {}
    unit_bodies = {}
    index_bodies(unit_ast, unit_bodies)
    for unit in units:
        body = top_body(unit_ast, unit, unit_bodies)
        if body is None:
            raise AstError(f"no default elaboration of {unit}")
        defaults[unit] = parameters(body)

    bodies = {}
    index_bodies(top_ast, bodies)
    body = top_body(top_ast, top, bodies)
    if body is None:
        raise AstError(f"no elaboration of {top}")
    instances = []
    collect(body.get("members", []), "", units, bodies, instances)
    if not instances:
        raise AstError(f"no unit instance under {top}")

    differing = 0
    for name, module, values in sorted(instances):
        changed = [f"{key}={value} (laid out at {defaults[module].get(key)})"
                   for key, value in sorted(values.items())
                   if defaults[module].get(key) != value]
        if changed:
            differing += 1
            print(f"{name:40s} {module:16s} differs: {', '.join(changed)}")
        else:
            print(f"{name:40s} {module:16s} default")
    print(f"{len(instances)} unit instances, {differing} not at the parameters of their layout")

if __name__ == "__main__":
    try:
        main()
    except (AstError, KeyError, OSError, ValueError) as error:
        sys.exit(f"unit_params.py: {error}")
